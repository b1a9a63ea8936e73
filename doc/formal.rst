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

``make formal`` runs every default task of every job with two engines at a
time, writes the work folders and logs to ``build/formal``, prints one line
per task and the wall time of each job, and fails unless every task passes.
``FORMAL_SKIP`` names ``job:task`` pairs to leave out. The two order tasks
of the ``top`` job do not finish (see Top level), so they are not default
tasks and run only when named. In
the recorded run of that CI part, with two engines at a time on a machine
shared with layout runs, the jobs other than ``top`` took 4 min 48 s and the
two zeroize tasks of ``top`` 9 min 4 s, 13 min 52 s in all. In the
``.ci/run`` on two cores the jobs other than ``top`` took 3 min 42 s and
``top`` 16 min 25 s.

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
     - 4 s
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
     - 57 s
   * - ``egress_buf``
     - ``sj_egress_buf``, 2 bits wide, one lane at depths 6 and 48, two
       lanes at depths 10 and 48
     - k-induction, depth 4
     - pass, unbounded
     - 72 s
   * - ``egress``
     - ``sj_egress``, one lane, package depths (80 pieces, 16 headers)
     - ``abc bmc3``
     - pass, bounded at 10 cycles from reset
     - 81 s
   * - ``ingress``
     - ``sj_ing_port`` and ``sj_ing_cbuf``, one lane, wired as in
       ``sj_ingress``, repacker pops free
     - k-induction, depth 3
     - pass, unbounded
     - 64 s
   * - ``top``, ``zeroize`` and ``zeroize_cover``
     - ``sj_top``, small build at ``NumCtx`` 4, ``NumSlots`` 2, ``NumNs`` 2,
       cipher cut
     - ``abc pdr``, and ``smtbmc yices`` for the cover
     - pass, unbounded. The cover reaches a finished zeroize at step 41.
     - 3 min 50 s and 9 min 13 s, run side by side
   * - ``top``, ``order``
     - as for ``zeroize``, with the short pipeline and the preset namespace
       table of the order tasks
     - ``abc bmc3``, depth 140
     - did not finish. No counterexample in frames 0 to 28, then stopped by
       the 900-second timeout inside frame 29.
     - 15 min
   * - ``top``, ``order_cover``
     - as for ``order``
     - ``smtbmc yices``, depth 140
     - did not finish. A passed byte leaves in each direction at step 29,
       and no stealing pair is reached.
     - stopped after 6 min
   * - ``top``, ``order_control`` (not a default task)
     - as for ``order``, with two egress bytes swapped
     - ``smtbmc yices``, depth 40
     - pass, the expected failure of ``byte_in_place`` at step 29
     - 5 min 16 s

Every job also has a cover task that must reach its cover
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
     - every ingress byte leaves its direction's egress once, under its own
       context and at the place in its context's stream that ciphertext
       stealing gives it, as its ciphertext or as zero with the error flag,
       and every byte of an I/O that fails as a whole carries the flag. An
       encrypt egress never carries plaintext, and no byte leaves without
       passing the lane.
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
bound by ``egress_buf``, at depth 48 as well as at small depths (the
package depth is 80), and the header queue is an ``sj_fifo``. The
``ingress`` job needs no bound, because its helper assertions locate every
beat in the 64-entry buffer.

Top level
---------

The top-level harness ``formal/top/sj_top_fv.sv`` runs the small build at
``NumCtx`` 4, ``NumSlots`` 2 and ``NumNs`` 2 with the cipher cut out. Four
formal-only files in ``formal/top/`` replace RTL modules of the same name:

.. list-table::
   :header-rows: 1

   * - Replaced module
     - Model
   * - ``sj_aes_lane``
     - the real ``sj_lane_ctl`` pipeline of ``LaneLatency`` stages, carrying
       the block beside the tag, with the cipher replaced by XOR with a mask
       whose bytes are all ``0x5a``, or all ``0x3c`` when the tag marks a
       recombined block. A tweak encryption comes out as zero.
   * - ``sj_keymgr_unwrap``
     - a load ends after a free number of cycles with a free result of
       ``LoadOk``, ``LoadIntegrity`` or ``LoadSameKeys``
   * - ``sj_regs``
     - namespace commits, loads and zeroizes arrive as free pulses under the
       guards the APB register file applies, with no aborts
   * - ``sj_gf128_mul`` (order tasks only)
     - never busy and never done, with an assertion (``jump_unused``) that
       it is never started

With a mask cipher the tweak cancels, since XTS computes
``E(P xor T) xor T``, so the harness knows every output byte without
modelling AES or the tweak. We go one step further and let every tweak
encryption return zero, so every tweak in the design is zero and the solver
no longer carries 128-bit tweaks through the tweak queue, the records and
the sequencer. The price is that a tweak paired with the wrong block no
longer shows in the proof. The top-level tests compare every ciphertext with
OpenSSL, which covers that case. In a unit without a tail a byte leaves at
its own place as ``P xor 0x5a``. Ciphertext stealing moves bytes, and the
harness follows them. For a unit of ``u = 16 m + b`` bytes with ``b`` > 0,
the last ``16 + b`` bytes leave as follows:

.. list-table::
   :header-rows: 1

   * - Input byte (offset in the unit)
     - Leaves at
     - Value
   * - ``16 (m - 1) + i``, ``i < b``
     - 16 bytes later, in the tail
     - ``P xor 0x5a``
   * - ``16 (m - 1) + i``, ``b <= i < 16``
     - its own place
     - ``P xor 0x66`` (through the lane twice)
   * - ``16 m + i``, the tail
     - 16 bytes earlier
     - ``P xor 0x3c``

The same table holds for both directions, because the decrypt side runs the
held block through the lane first and the recombined block second, as the
encrypt side does. The second mask matters. With one mask the bytes that
pass the lane twice would leave as plaintext, so the harness could not tell
them from bytes that skipped the cipher.

A plaintext byte reaching the encrypt egress, a byte that skipped the lane,
or a byte under another context or at another place in its context's stream
all show as a wrong byte. The properties are:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``byte_in_place``
     - the tracked byte, where it leaves, is zero with the error flag, or
       carries no error flag and the value of the table. A byte of an I/O
       that must fail as a whole must carry the error flag.
   * - ``enc_no_plaintext``
     - a tracked encrypt byte never leaves with its plaintext value
   * - ``byte_not_skipped``
     - the tracked byte's context never emits past the byte's place before
       the byte has left
   * - ``enc_within_stream``, ``dec_within_stream``
     - a context never emits more bytes than it has taken in, and every
       egress beat names a context below ``NumCtx``

For the order tasks the namespace table starts committed. A commit takes
about 70 cycles in the scope resolver, and every trace used to pay for it
before its first I/O could pass. The script cuts the resolver's table flops
(``table_q``) into free values, and the harness holds every entry, from step
0 on, at one that a commit would have written: enabled or not, a unit size
from 16 to 48 bytes, the unit range 0 to 255, a free epoch, and a free
linear or rotation mapping whose slots all lie below ``NumSlots``. No commit
or disable is issued then. This is sound for the order property, because
the resolution pipeline, the intake and the sequencer read only the table,
and none of them can tell how an entry got there. What the proof gives up
is a command that meets traffic on its namespace (a commit that bumps the
epoch under a running I/O, or a disable), which the top-level tests cover.
With the harness parameter ``PresetScope`` at 0 and the two ``cutpoint``
lines taken out of the script, the command path runs again under the host
rules it had before (a commit always writes the fixed unit size and range,
no disables, and no commit while a descriptor for an off namespace waits).

The host keeps the rules of the interface that the harness needs to know
each unit's layout. A descriptor, held until its handshake, names a free
context, a namespace below ``NumNs``, a unit in range and 1 to 128 bytes,
with ``j`` = 0. Its chunks, of 1 to 64 bytes, follow it on its direction and
stay inside the I/O. The harness works out whether the I/O must fail as a
whole, in which case every byte must carry the error flag and no block is
held. That is the case when the namespace is off, or when the I/O ends
inside a held block or tail or off a block boundary, which the harness finds
without a divide. To keep the namespace case exact, the enable bits never
change. Units may still fail one by one (empty, loading or zeroized slot, or
a unit past 255), and a stealing pair of a failed unit leaves as zeros at
the places of the table. Framing faults, overruns and idle chunks are
covered by the ``ingress`` job and left out here. The ``zeroize`` tasks drop
these host rules and keep only framed chunks on contexts below ``NumCtx``.

The order tasks also run with a shorter pipeline. The script copies the
package with ``LaneLatency`` 2, ``EgressDepth`` 8, ``ChunkBufBeats`` 8,
``EgressHeaderDepth`` 4, ``TweakQueueDepth`` 4, ``FirstTweakDepth`` 2 and
``IoBytesW`` 14, and checks that every edit took effect. The intake reduces
the I/O end modulo a unit size that is not a multiple of 16 one bit a cycle
over ``IoBytesW + 1`` bits, so the narrower byte count takes 18 cycles off
every descriptor of a namespace with a tail. With ``j`` = 0 and at most 128
bytes no sum in the intake or the planner comes near 14 bits. Because every
I/O starts at block 0 the alpha jump never runs, and the order tasks replace
its multiplier by an idle stand-in whose assertion proves that. Every unit
sizes its delay lines, queues and credits from these constants, so the
design stays consistent. A stealing pair passes a lane three times (its
tweak, the held block and the recombined block), so at the real latency of
28 it could not reach egress before cycle 90 or so. The zeroize tasks use
the real package.

The cut models leave their free values undriven, and the script turns them
into free inputs with ``setundef -anyseq`` before ``prep``, because
``read_slang`` drops the ``anyseq`` attribute. Without that line the commands
are constant zero and the zeroize proof passes without any zeroize ever
starting.

Results
~~~~~~~

The zeroize property proves without a bound with ``abc pdr``. A key
manager that holds its final write while a load runs fails it, so the proof
is not vacuous, and ``zeroize_cover`` reaches a finished zeroize at step 41.

The order tasks still do not finish, so they are not default tasks of
``make formal``. With the table preset, a
descriptor is accepted at step 5 and ``order_cover`` reaches a passed byte
in both directions at step 29 (``enc_byte_out`` and ``dec_byte_out``, with
``failed_byte_out`` in the same step), which no earlier set-up reached. The
run was stopped after 6 minutes in step 29, so ``tail_byte_out`` and
``interleaved_tail_out`` remain unreached. From the traces we estimate the
interleaved stealing case at about step 55: the descriptor with a tail needs
about 20 cycles in the intake, the first byte leaves about 24 cycles after
its descriptor is accepted, and the second I/O and the recombined block add
about 10 more.

``abc bmc3`` checked frames 0 to 28 of ``order`` without a counterexample in
73 seconds and then stayed in frame 29, the first frame where a byte can
leave, until the 900-second timeout. ``smtbmc yices`` behaves the same way
(steps 0 to 28 in 2 min 17 s, then step 29 undecided when stopped after 4
minutes), and so does ``smtbmc bitwuzla`` (steps 0 to 26 in 2 min 47 s, then
step 27 undecided when stopped after 2 minutes). Giving every flop and
memory word without a reset a zero start value did not help either: that run
stalled in step 28. The hard frame does not depend on the assertion. In
short runs with only ``byte_in_place``, or only the two stream-count
assertions, with both unit sizes fixed (32 and 24 bytes), or with chunks in
multiples of 8 bytes and a fixed byte value, the solver sat in step 27, 28
or 29 for one to four minutes each time before we stopped it. With encrypt
traffic only, both unit sizes at 32 bytes and every chunk and I/O a multiple
of 16 bytes, step 29 took about 5 minutes and step 30 was still open after 4
more. So the bound of about 55 cycles is out of reach for plain BMC on this
model, and the proof has to become unbounded, with helper assertions in the
planner, sequencer, stealing unit and egress that tie their state to the
harness's shadow state as the ``ingress`` job does, or has to be split at
the sequencer's interfaces.

The control task ``order_control`` runs ``order`` on a copy of the egress
unit that swaps the first two bytes of every beat. It is not a default
task. ``smtbmc yices`` finds the failure of ``byte_in_place`` at step 29 in
5 min 16 s, and the task passes because it expects the failure.

Before the table preset, ``order_cover`` reached only ``failed_byte_out``
(step 29) in 15 minutes, since every I/O failed until a commit finished.
Holding every descriptor back until its namespace was on got ``abc bmc3``
through frame 43 without any byte reaching egress.

The file list of ``top.sby`` names the packages and the replaced modules and
finds every other module by name in the ``rtl/`` folders (``-y``), so a new
unit needs no change there unless it adds a package or a folder.
