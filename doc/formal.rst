Formal verification
===================

SymbiYosys proves the properties that simulation is most likely to miss:
order, nothing lost or duplicated, the newest value of a record, and
progress within a bound. Each job in ``formal/`` pairs a harness module with
one unit. The harness drives the unit's inputs freely, constrains them only
by the contract of the interface, and checks the outputs with shadow logic
and one-expression assertions, because Yosys takes neither sequences nor
implications. Every property also exists as a concurrent assertion in a
checker. The checkers sit under ``rtl/chk/``. The top-level builds bind
every checker there, and a unit build binds the checkers its ``files.f``
lists.

``make formal`` runs every job with two engines at a time, writes the work
folders and logs to ``build/formal``, prints one line per task and fails
unless every task passes. In the run recorded below, on cores shared with
other work, the jobs other than ``top`` took about 6 minutes and the
top-level ``zeroize`` task almost 10. The ``order`` task never finishes, so
``make formal`` fails on it.

How the harnesses work
----------------------

Most properties follow one entry, picked at random, through the unit. The
harness raises a free ``pick`` input in the cycle the entry is accepted,
records its value, and counts how many entries are ahead of it. The pop
that takes the entry at the head must return the recorded value. The
solver chooses the entry and every input around it, so a pass covers every
position in every input sequence. Together with an exact occupancy count
this shows that each entry leaves once, in order and unchanged. The shared
tracker is ``formal/common/sj_track_fv.sv``.

The tracker counts a pop only against entries already held, so it cannot
follow ``sj_ready_skid``, which hands a beat to its output in the cycle the
beat arrives while its entry is empty. That harness keeps a one-entry
reference copy instead, which is exact for a unit of one entry. Its
``in_ready`` must equal "the reference entry is empty", a value held in a
flop, so the proof also shows that ``in_ready`` never depends on
``out_ready`` or any other input in the same cycle.

A head FIFO that accepts while full, or that shows its last entry instead of
entry 0, fails ``head_fifo``. A ready skid whose ready follows ``out_ready``,
or whose output is registered, fails ``ready_skid``.

The ingress and egress harnesses follow one byte or beat with a nonzero
value while every other byte is zero. These units never branch on data, so
a single marked value stands for any data, and the solver no longer has to
carry 128-bit words through the byte shifters.

Unbounded proofs use ``abc pdr`` or k-induction. Where k-induction needs
help, the harness adds helper assertions that tie the unit's internal state
to the shadow state (for example the FIFO pointers to the count, or the
tracked beat to the RAM word that holds it). Helpers are proved like every
other assertion.

Jobs
----

Every job ran with two engines at a time. The wall time is that of the
whole job, with all its tasks including the cover tasks.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit and size
     - Engine
     - Result
     - Wall time
   * - ``fifo``
     - ``sj_fifo``, 2 bits wide, depths 1, 3, 4 and 16
     - k-induction, depth 4
     - pass, unbounded
     - 3 s
   * - ``head_fifo``
     - ``sj_head_fifo``, 2 bits wide, depths 1, 3, 4 and 16
     - ``abc pdr``
     - pass, unbounded
     - 5 s
   * - ``skid``
     - ``sj_skid``, 2 bits wide
     - ``abc pdr``
     - pass, unbounded
     - 1 s
   * - ``ready_skid``
     - ``sj_ready_skid``, 2 bits wide
     - ``abc pdr``
     - pass, unbounded
     - 1 s
   * - ``rec_wbuf``
     - ``sj_rec_wbuf``, ``NumCtx`` 4, 4 bits wide, 2 and 3 entries
     - ``abc pdr``
     - pass, unbounded
     - 3 s
   * - ``jump``
     - ``sj_tweak_jump``
     - ``abc pdr``
     - pass, unbounded
     - 73 s
   * - ``egress_buf``
     - ``sj_egress_buf``, 2 bits wide, one lane at depths 6 and 48, two
       lanes at depths 10 and 48
     - k-induction, depth 4
     - pass, unbounded
     - 89 s
   * - ``egress``
     - ``sj_egress``, one lane, package depths (48 pieces, 16 headers)
     - ``abc bmc3``
     - pass, bounded at 10 cycles from reset
     - 99 s
   * - ``ingress``
     - ``sj_ing_port`` and ``sj_ing_cbuf``, one lane, wired as in
       ``sj_ingress``, repacker pops free
     - k-induction, depth 3
     - pass, unbounded
     - 85 s
   * - ``top``, ``zeroize`` task
     - ``sj_top``, small build at ``NumCtx`` 4, ``NumSlots`` 2, ``NumNs`` 2,
       cipher cut
     - ``abc pdr``
     - pass, unbounded
     - 9 min 47 s
   * - ``top``, ``order`` task
     - as for ``zeroize``
     - ``abc bmc3``, depth 80
     - did not finish, no counterexample in frames 0 to 40, stopped
       inside frame 41
     - stopped from outside after 35 min 54 s, and after 27 min 51 s on a
       repeat, short of a 40-minute limit

Every job except ``top`` also has a cover task that must reach its cover
statements (a full FIFO with the tracked entry leaving, a beat passing
straight through the empty ready skid, the egress buffer RAM wrapping with the
tracked piece inside, a fill beat reaching the repacker, the longest jump
finishing after 103 cycles, and so on). A cover task that fails to reach one
shows that its harness has become vacuous.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Checker in simulation
   * - ``sj_fifo``, ``sj_skid``
     - every entry leaves once, in order and unchanged, the count equals the
       entries held, ready drops only when full and valid only when empty
     - ``sj_fifo_order_chk``, ``sj_skid_order_chk``
   * - ``sj_head_fifo``
     - as for ``sj_fifo``, and the head holds while stalled
     - ``sj_fifo_chk`` and ``sj_fifo_order_chk``, bound by
       ``sj_head_fifo_chk``
   * - ``sj_ready_skid``
     - every beat leaves once, in order and unchanged. ``in_ready`` is high
       exactly while the entry is empty, a beat that arrives then is on the
       output in the same cycle, valid is never raised without a beat, and
       the output holds while stalled.
     - ``sj_ready_skid_chk``, ``sj_ready_skid_order_chk``
   * - ``sj_rec_wbuf``
     - a read returns the newest write to its context, including a write in
       the same cycle, and a held result follows later writes to that
       context. A write is never refused, and the snoop port repeats each
       write.
     - ``sj_rec_wbuf_chk``, ``sj_rec_wbuf_flow_chk``
   * - ``sj_tweak_jump``
     - a result within 200 cycles of its request, one request at a time, no
       result without a request, and the result carries its own tag
     - ``sj_tweak_jump_chk``, ``sj_tweak_jump_tag_chk``
   * - ``sj_egress_buf``
     - every piece leaves once and in order, one credit the cycle after each
       pop, the head is contiguous from lane 0, and a piece among the oldest
       ``Lanes`` is shown at the head within 2 cycles
     - ``sj_egress_buf_order_chk``
   * - ``sj_egress``
     - every byte of every piece leaves once, in order, in its own chunk and
       at its own offset, a failed byte as zero with the error flag.
       ``tlast`` comes on the beat the header's byte count calls for, and the
       beat carries its header's context, byte count and ``io_end``. Bytes
       past the chunk end are zero and a stalled beat holds. A credit
       follows a piece, and every credit is back once every byte has left.
     - ``sj_egress_order_chk``, ``sj_egress_chk``
   * - ``sj_ing_port``, ``sj_ing_cbuf``
     - every accepted beat, and every zero beat filled in after an early
       ``tlast``, reaches the repacker's window once and in order with its
       failed and chunk-end bits, and ``tready`` stays low until the fill is
       done. Every chunk header reaches the planner once and in order with
       its own context and byte count, and holds while stalled.
     - ``sj_ingress_order_chk``
   * - ``sj_top``
     - a zeroize is done within 96 cycles of its command, under any traffic
     - ``sj_keymgr_chk`` (``zero_within_limit``)
   * - ``sj_top``
     - every ingress byte leaves its direction's egress once, in the order of
       its context's stream and under its own context, as its ciphertext
       or as zero with the error flag, so an encrypt egress never carries
       plaintext
     - ``sj_top_stream_chk`` for the byte count of every context, and the
       top-level scoreboard for the data

The checkers pass in every top-level test of the small build. The unit
tests of egress, ingress, the record buffer, the jump and the context table
pass with them too, when the checker files are added to their ``files.f``
lists, which do not name them yet.

The egress and ingress environments keep the contracts of the internal
interfaces in the microarchitecture description: a piece arrives only after its chunk's header, its
bytes add up to the header's count, the sequencer never has more than
``EgressDepth`` pieces outstanding, and the repacker pops at most the two
beats its window shows.

Bounds and sizes
----------------

``EgressDepth``, ``EgressHeaderDepth`` and ``ChunkBufBeats`` are package
constants, so the ``egress`` job runs at the real depths. It has no helper
assertions for the packer yet and is bounded at 10 cycles from reset, which
covers several chunks with short, failed and full pieces and output
backpressure. A piece that takes the buffer's RAM path all the way to the
output needs more than 14 cycles and is not reached. The buffer itself,
including its RAM path and the wrap of the RAM ring, is proved without a
bound by ``egress_buf``, at the real depth of 48 as well as at small depths,
and the header queue is an ``sj_fifo``. The ``ingress`` job needs no bound,
because its helper assertions locate every beat in the 64-entry buffer.

Top level
---------

The top-level harness ``formal/top/sj_top_fv.sv`` runs the small build at
``NumCtx`` 4 and ``NumSlots`` 2 with the cipher cut out. Four formal-only
files in ``formal/top/`` replace RTL modules of the same name:

.. list-table::
   :header-rows: 1

   * - Replaced module
     - Model
   * - ``sj_aes_enc_lane``, ``sj_aes_dec_lane``
     - the real ``sj_lane_ctl`` pipeline of ``LaneLatency`` stages, carrying
       the block beside the tag, with the cipher replaced by XOR with a mask
       whose bytes are all ``0x5a``
   * - ``sj_keymgr_unwrap``
     - a load ends after a free number of cycles with a free result of
       ``LoadOk``, ``LoadIntegrity`` or ``LoadSameKeys``
   * - ``sj_regs``
     - namespace commits, loads and zeroizes arrive as free pulses under the
       guards the APB register file applies, with no aborts

With the mask cipher, XTS gives ciphertext = plaintext XOR mask whatever the
tweak, so the harness knows the expected byte without modelling AES. A
plaintext byte reaching the encrypt egress, a byte that skipped the lane, or
a tweak that differs before and after the lane all show as a wrong byte. The
host is well behaved in this harness: framed chunks of at most 64 bytes on
contexts below ``NumCtx``, descriptors with ``j`` = 0. Framing faults are
covered by the ``ingress`` job.

The cut models leave their free values undriven, and the script turns them
into free inputs with ``setundef -anyseq`` before ``prep``, because
``read_slang`` drops the ``anyseq`` attribute. Without that line the commands
are constant zero and the zeroize proof passes without any zeroize ever
starting.

The zeroize property proves without a bound with ``abc pdr``, in 9 min 47 s
in the recorded run on loaded cores. A key manager that holds its final write
while a load runs fails it, so the proof is not vacuous. The order property
does not finish. Every piece passes a 28-stage lane, so no byte can reach
egress before cycle 41 or so. ``abc bmc3`` checks frames 0 to 40 in under
two minutes, with no counterexample, and then stalls in frame 41. In the
recorded runs, each given 40 minutes, frame 41 was still open after 25 and
23 minutes when the runs were stopped from outside. A successful I/O, which
needs its tweak from the same lane first, reaches egress only near cycle 80.
The ``order`` task therefore stops at its 300-second timeout and
``make formal`` fails on it, as it must until the proof is made tractable,
for example with induction helpers in the sequencer and planner like those
of the ingress job. The ``cover`` task of ``top.sby`` is not run by
default, because its first cover statement also lies beyond cycle 40. It is
run by hand (``sby -f formal/top/top.sby cover``) after a change to the
top-level harness.

The file list of ``top.sby`` names the packages and the replaced modules and
finds every other module by name in the ``rtl/`` folders (``-y``), so a new
unit needs no change there unless it adds a package or a folder.
