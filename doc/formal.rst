Formal verification
===================

SymbiYosys proves the properties that simulation is most likely to miss:
order, nothing lost or duplicated, the newest value of a record, and
progress within a bound. Each job in ``formal/`` pairs a harness module with
one unit. The harness drives the unit's inputs freely, constrains them only
by the contract of the interface, and checks the outputs with shadow logic
and one-expression assertions, because Yosys takes neither sequences nor
implications. Every property also exists as an assertion in a checker. The
checkers sit under ``rtl/chk/``. The top-level builds bind every checker
there, and a unit build binds the checkers its ``files.f`` lists.

The order of the data path and the absence of plaintext on the write
egress are proved unit by unit. Each internal interface of one direction
has a contract, one checker that the proof of the driving unit asserts and
the proof of the receiving unit assumes, and the same checkers are bound as
assertions in every top-level test. The section Composition says how the
unit proofs add up to the block's two invariants and where they do not yet.

``make formal`` runs every default task of every job with two engines at a
time, writes the work folders and logs to ``build/formal``, prints one line
per task and the wall time of each job, and fails unless every task passes.
The jobs run one after another, except the planner job, which starts once
the egress job is done and runs beside the jobs that follow. Its bounded
proof is one task of about 20 minutes, which alone would leave the second
engine idle.
``FORMAL_SKIP`` names ``job:task`` pairs to leave out. ``make ci`` runs
``make formal`` whole. The two order tasks of the ``top`` job do not finish
(see Top level), so they are not default tasks and run only when named.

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

The data path harnesses follow one byte, or one piece, with a nonzero value
while every other byte is zero. These units never branch on data, so a
single marked value stands for any data, and the solver no longer has to
carry 128-bit words through the byte shifters. The sequencer and the top
level replace the cipher by an XOR with a fixed mask (``0x5a``, or ``0x3c``
for a recombined block) and every tweak encryption by zero, so every output
byte is known without modelling AES (see Top level).

Unbounded proofs use ``abc pdr`` or k-induction. Where k-induction needs
help, the harness adds helper assertions that tie the unit's internal state
to the shadow state (for example the FIFO pointers to the count, or the
tracked beat to the RAM word that holds it). Helpers are proved like every
other assertion.

The data path jobs run at ``NumCtx`` 4 on a short copy of the package that
each job makes with ``formal/common/sj_pkg_short.sed`` (``LaneLatency`` 2,
``EgressDepth`` 8, ``ChunkBufBeats`` 8, ``EgressHeaderDepth`` 4,
``TweakQueueDepth`` 4, ``FirstTweakDepth`` 2, ``IoBytesW`` 14), and each
script checks with ``grep -c`` that every edit took effect. Every unit sizes
itself from these constants, so the contracts of neighbouring jobs meet at
the same sizes. The ``ingress`` job keeps the package constants, which for
its two units differ only in the buffer depth.

Every job has a cover task whose cover statements must be reached, and the
data path jobs also have a control task. A control task runs the proof on a
copy of the unit with one deliberate test bug, applied with ``sed`` in the
job's script and checked with ``grep -c``, and passes only when the proof
fails. These bugs exist only in the job's work folder.

Interface contracts
-------------------

A contract is one module under ``rtl/chk/`` with a parameter ``Assume``.
Every property in it is written once, through the ``SJ_CONTRACT`` macro of
``rtl/chk/sj_contract.svh``, which makes it an immediate assertion when
``Assume`` is 0 and an assumption when it is 1. The checker keeps whatever
shadow state it needs, per context where the property is about a context's
stream, and may show that state on output ports (for example the place in
the context's stream of each piece) for a harness to use. The
``*_contract_bind.sv`` files bind every contract into both directions of
``sj_top`` with ``Assume`` 0, so every top-level test checks them.

.. list-table::
   :header-rows: 1

   * - Interface
     - Checker
     - Asserted in
     - Assumed in
   * - chunk headers ``ing_ctx_hdr``, ingress to planner
     - ``sj_hdr_contract``
     - ``ingress``, unbounded
     - ``planner``
   * - plan records ``intake_plan_wr_*`` and context bits
       ``intake_plan_busy``, ``intake_plan_dir``, ``intake_plan_pending``,
       intake to both planners
     - ``sj_plan_contract``
     - ``intake``, unbounded
     - none. The ``planner`` and ``repack`` harnesses write the records by
       rules of their own.
   * - chunk buffer window ``cbuf_rpk_*``, inside ``sj_ingress``
     - ``sj_window_contract``
     - ``ingress``, unbounded
     - ``repack``
   * - plan segments ``ctx_ing_seg``, planner to repacker
     - ``sj_seg_contract``
     - ``planner``, bounded at 9 cycles
     - ``repack``
   * - egress chunk headers ``ctx_eg_hdr``, planner to egress
     - ``sj_eg_hdr_contract``
     - ``planner``, bounded at 9 cycles
     - ``egress``, its port rules only (``Chunks`` 0), because egress does
       not see the planner's chunk inputs
   * - piece groups ``ing_seq_*``, repacker to sequencer
     - ``sj_group_contract``
     - ``repack``, unbounded
     - ``seq``
   * - lane inputs and outputs ``seq_lane_*``, ``lane_seq_*``
     - ``sj_lane_contract``
     - ``seq``, on the real ``sj_lane_ctl`` of the cut lane
     - none. The sequencer proof contains the lane.
   * - finished pieces ``seq_cts_*`` (also ``seq_eg_*``), sequencer to
       stealing unit and egress
     - ``sj_piece_contract``
     - ``seq``, unbounded
     - ``cts``, ``egress``
   * - recombined pieces against their offer, sequencer to stealing unit
     - ``sj_recomb_issue_contract``
     - ``seq``, unbounded
     - ``cts``
   * - recombined block ``cts_seq_recomb_*`` and held-block credit
       ``cts_seq_credit``, stealing unit to sequencer
     - ``sj_recomb_contract``
     - ``cts``, unbounded
     - ``seq``, and ``egress`` for the credit only
   * - ``C_m`` on ``cts_eg_*``, stealing unit to egress
     - ``sj_cm_contract``
     - ``cts``, unbounded
     - ``seq``, for the credit a tail stands for, and ``egress``
   * - egress credits ``eg_seq_credit``, egress to sequencer
     - ``sj_credit_contract``
     - ``egress``, unbounded
     - ``seq``
   * - unit tweaks ``twk_seq_tq`` and first tweaks ``twk_seq_init``,
       tweak generator to sequencer
     - ``sj_tweak_contract``
     - ``tweak``, unbounded
     - none. The ``seq`` harness takes every tweak as zero.
   * - chunk framing at the egress inputs (headers against the pieces
       egress keeps)
     - ``sj_eg_chunk_contract``
     - no proof, top-level tests only
     - ``egress``

Each unit section below gives the properties of the contracts the unit
drives.

Jobs
----

Every job ran with two engines at a time. The wall time is that of the
whole job, with all its default tasks including the cover and control
tasks, as ``make formal`` printed it in the ``.ci/run`` given in the README,
on two cores. The whole ``make formal`` took 15 min 37 s there. The times of
the tasks that are not default come from earlier runs.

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
     - 1 s
   * - ``head_fifo``
     - ``sj_head_fifo``, 2 bits wide, depths 1, 3, 4 and 16
     - ``abc pdr``
     - pass, unbounded
     - 3 s
   * - ``skid``
     - ``sj_skid``, 2 bits wide
     - ``abc pdr``
     - pass, unbounded
     - 1 s
   * - ``ready_skid``
     - ``sj_ready_skid``, 2 bits wide
     - ``abc pdr``
     - pass, unbounded
     - under 1 s
   * - ``rec_wbuf``
     - ``sj_rec_wbuf``, ``NumCtx`` 4, 4 bits wide, 2 and 3 entries, each
       with the priority and the late hit select
     - ``abc pdr``
     - pass, unbounded
     - 4 s
   * - ``jump``
     - ``sj_tweak_jump``
     - ``abc pdr``
     - pass, unbounded
     - 30 s
   * - ``tweak``
     - ``sj_tweak_gen`` with its queues and skids, as in the small build
       (``TweakSlot``), ``NumCtx`` 4, short package, resolver, key port,
       lane and jump cut, moved values narrowed
     - k-induction, depth 14
     - pass, unbounded. The cover reaches a context's next unit after
       another context's unit, with a jumped first tweak written, at step
       18, and the control copy fails at step 18.
     - 4 min 2 s, the sum of its three tasks run apart (shared machine,
       not a CI run)
   * - ``egress_buf``
     - ``sj_egress_buf``, 2 bits wide, one lane at depths 6 and 48, two
       lanes at depths 10 and 48
     - k-induction, depth 4
     - pass, unbounded
     - 38 s
   * - ``ingress``
     - ``sj_ing_port`` and ``sj_ing_cbuf``, one lane, wired as in
       ``sj_ingress`` of the small build's write port, package constants,
       repacker pops and tweak bubble requests free
     - k-induction, depth 3
     - pass, unbounded, with the header and window contracts asserted
     - 52 s (shared machine, not a CI run)
   * - ``intake``
     - ``sj_ctx_intake``, ``NumCtx`` 4, ``NumNs`` 2, byte counts narrowed
       (``IoBytesW`` 12, ``UnitBytesW`` 12, ``BlockIdxW`` 7)
     - k-induction, depth 3
     - pass, unbounded, with the plan record contract asserted. The cover
       reaches a second context's record while the first context's stealing
       I/O is open at step 27, and the control copy fails at step 22.
     - 1 min 49 s (two tasks at a time, shared machine, not a CI run)
   * - ``planner``
     - ``sj_planner`` of the write direction, ``NumCtx`` 4, short package,
       chunk headers under ``sj_hdr_contract``, plan records written by the
       harness
     - ``abc bmc3``, and ``smtbmc yices`` for the cover and control
     - pass, bounded at 9 cycles from reset. The cover takes the tail of a
       stealing I/O, in a chunk of its own after another I/O's chunk, at
       step 9, and the control copy fails at step 7.
     - 20 min, almost all of it the bmc task's frame 8, beside layouts,
       synthesis and top-level tests (not a CI run)
   * - ``repack``
     - ``sj_repack``, one lane, ``NumCtx`` 4, short package, segment and
       window contracts assumed
     - k-induction, depth 2, and BMC for the tracked byte, ``smtbmc
       bitwuzla``
     - pass, unbounded for the group contract, the tracked byte bounded at
       7 cycles from reset. The cover reaches two interleaved I/Os with a
       stealing tail at step 6, and the control copy fails at step 4.
     - 3 min 39 s on one core (``-j 1``), run alone
   * - ``seq``
     - ``sj_xts_seq`` with ``sj_seq_unit``, ``sj_seq_steal``,
       ``sj_seq_exit``, ``sj_lane_feed`` and the cut lanes (real
       ``sj_lane_ctl``), one and two lanes, ``NumCtx`` 4, ``NumNs`` 2, short
       package, both directions
     - k-induction, depth 4, and ``abc bmc3`` at two lanes
     - pass, unbounded at one lane and bounded at 15 cycles from reset at
       two lanes, both directions, with idle groups free between a held
       block and its tail. The covers reach the interleaved stealing pair
       and an idle group's piece inside a pair at step 14 at both lane
       counts, and all three control copies fail.
     - 2 min 7 s with two engines at a time (shared machine, not a CI run)
   * - ``cts``
     - ``sj_cts``, ``NumCtx`` 4, one and two lanes, short package
     - k-induction, depth 3
     - pass, unbounded, at one and two lanes. The cover reaches a tail in a
       chunk of its own after another context's chunk at step 7, and both
       control copies fail.
     - 60 s (shared machine, not a CI run)
   * - ``egress``
     - ``sj_egress``, one lane on the short package (8 pieces, 4 headers)
       and two lanes with 16 pieces, with the piece, recombined block,
       ``C_m``, egress header and chunk contracts assumed
     - ``smtbmc bitwuzla``, induction of depth one split into 29 tasks at
       one lane, BMC at two lanes
     - pass, unbounded at one lane and bounded at 7 cycles from reset at two
       lanes. The cover reaches a ``C_m`` through the RAM path after
       interleaved chunks at step 14 (one lane) and 12 (two lanes, in a
       task that is not default), and both control copies fail.
     - 11 min 29 s with two engines at a time, of which ``bmc_l2`` took
       6 min 22 s (shared machine, not a CI run)
   * - ``top``, ``zeroize`` and ``zeroize_cover``
     - ``sj_top``, small build at ``NumCtx`` 4, ``NumSlots`` 2, ``NumNs`` 2,
       cipher cut
     - ``abc pdr``, and ``smtbmc yices`` for the cover
     - pass, unbounded. The cover reaches a finished zeroize at step 41.
     - 4 min 51 s (shared machine, not a CI run)
   * - ``top``, ``order`` (not a default task)
     - as for ``zeroize``, with the short pipeline and the preset namespace
       table of the order tasks
     - ``abc bmc3``, depth 140
     - did not finish. No counterexample in frames 0 to 28, then stopped by
       the 900-second timeout inside frame 29.
     - 15 min
   * - ``top``, ``order_cover`` (not a default task)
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

Composition
-----------

The two invariants are stated for one direction at a time: every ingress
byte leaves that direction's egress exactly once, under its own context and
at the place in its context's stream that ciphertext stealing gives it, as
its lane output or as zero with the error flag, and no write-direction
egress byte carries its plaintext value. They follow from the unit proofs
along the data path, each link handing the next one a stream whose places
it has fixed.

.. list-table::
   :header-rows: 1

   * - Link
     - Job
     - What it hands on
   * - descriptor intake
     - ``intake``
     - one plan record per accepted descriptor, on its direction's port,
       with the layout the checks allow unless the record has failed, and
       the busy, direction and setup-pending bits of every context
   * - port and chunk buffer
     - ``ingress``
     - every accepted beat, and every zero fill beat after an early
       ``tlast``, reaches the repacker's window once and in order, with its
       failed and chunk-end bits, and every chunk's header reaches the
       planner once and in order
   * - planner
     - ``planner``
     - the segments of every chunk, in chunk order, adding up to the chunk's
       bytes and marked for the context's place in its I/O, and one egress
       header per chunk with the egress byte count
   * - repacker
     - ``repack``
     - every window byte, once, in the piece and lane its segment gives, at
       its place in the context's stream (the group contract's
       ``piece_place``)
   * - sequencer
     - ``seq``
     - input piece ``k`` of a context leaves as output piece ``k`` of that
       context with its byte count and flags, as the lane output or as zero
       with the fail bit. A held block, its tail and the recombined block
       leave in that order.
   * - stealing unit
     - ``cts``
     - the tail's bytes joined with the held block as the recombined block,
       and ``C_m`` with the tail's context, byte count and ``chunk_last``
   * - egress
     - ``egress``
     - every byte of every piece at its own offset in its own chunk, a
       failed byte as zero with the error flag, ``tlast`` and the sideband
       of the chunk's header

Because each piece keeps its byte count through the sequencer, and the
stealing unit only rearranges the bytes of a stealing pair as the table in
Top level gives, a byte's place in its context's stream is the same number
on every interface. The plaintext property needs no composition beyond
this. The sequencer proof shows that a write-direction piece other than a
tail leaves as the lane output or as zeros, the stealing unit sends a tail's
bytes only inside the recombined block, which goes back through the lane,
and egress drops every held block and tail piece it receives (its proof lets
them carry any data).

The ``seq`` and ``cts`` jobs assume each other's contracts. This circular
use is sound for these safety properties because neither unit has a path
from an input port to an output port that passes no flop (``make
unit-paths`` checks every layout entry), so what a unit drives in a cycle is
fixed by its inputs in earlier cycles. An induction over the cycles from
reset then shows that both contracts hold in every cycle. The handshake
properties read the receiver's ready in the same cycle, and every such ready
comes from a flop of the receiver.

The theorem is not yet complete. These are the gaps, each an assumption
that no proof discharges or a link that is proved only for a bounded time:

- The ``planner`` proof is bounded at 9 cycles from reset, so the segment
  and egress header contracts are proved only for those first cycles, and
  beyond them they are checked as assertions in the top-level tests alone.
  No solver finished the next step in 5 to 14 minutes. At the planner two
  interleaved I/Os with a stealing tail need 10 cycles, since the cover
  takes that tail's segment at step 9. Each further frame costs about ten
  times the one before, also with two contexts, narrowed values and ready
  inputs held high, so narrowing the harness does not close that gap. The
  planner's induction lacks an invariant that ties every queued segment to
  the place the segment contract expects for it, and the egress header
  count of a chunk cut in part.
- The ``repack`` proof covers the group contract without a bound, but the
  tracked byte, which shows that every window byte leaves once in its piece
  and at its place, only for 7 cycles from reset. Its induction lacks
  helpers for the byte in the window and in the carry record.
- The ``planner`` and ``repack`` harnesses write plan records by rules of
  their own instead of assuming ``sj_plan_contract``, and only for a
  context whose I/O has ended. The repack
  harness also keeps its own rules for the chunk headers it does not
  receive (a context below ``NumCtx``, at most 64 bytes, at most two chunks
  outstanding) and for the window addressing (every chunk starts on a beat
  of its own and its beats are the ones its segments call for).
- ``sj_eg_chunk_contract`` is assumed by the egress proof and asserted by
  no proof, only in the top-level tests. It states that the kept pieces of
  a chunk carry its header's context and add up to its byte count with
  ``chunk_last`` on the last, chunk by chunk in header order. To derive it, the piece and group
  contracts would need a rule for ``chunk_last`` on the piece that ends at
  the chunk's last egress byte, the egress header contract a chunk start
  place per header, and every contract the order of chunks across
  contexts, because egress keeps one header queue for all of them.
- The ``cts`` job assumes ``tail_after_hold`` of the piece contract, so it no
  longer reaches a tail that finds nothing parked, which only a reset leaves
  behind.
- Descriptor intake is proved against ``sj_plan_contract`` without a
  bound, but at narrowed byte counts, and no job assumes that contract yet.
  The contract leaves out intake's first-tweak request and its refusal and
  error reports.
- Every tweak is zero in the sequencer and top-level jobs. The ``tweak``
  job proves the generator's side (every unit tweak is the lane result for
  its own context and unit, in the planner's request order, and every first
  tweak the jump product or lane result, in intake order), on values
  narrowed to 2 and 8 bits. No job assumes that contract yet, so that a
  block gets its unit tweak times alpha to the power of its block number,
  and the swap of the last two tweaks in decryption, rest on the top-level
  tests, which compare every ciphertext with OpenSSL. The key manager's
  read port is in no job.
- At two lanes, as in the large build, only the stealing unit is proved
  without a bound. The sequencer is proved for 15 cycles from reset in both
  directions, which reach the interleaved stealing pair, and egress for 7
  cycles, which reach pieces on both lanes, a stealing pair with its C_m
  and a piece ahead of its header, but neither the RAM path nor a C_m after
  another context's chunk. The
  repacker's two-lane task is bounded at 5 cycles and is not a default
  task. The helper assertions of the sequencer and egress follow one piece
  a cycle, and two-lane helpers are not written yet. Beyond these bounds
  the large build's two-lane data path is checked by the bound contracts in
  simulation only. Every job runs at ``NumCtx`` 4.

The whole-block task ``order`` of the ``top`` job would close every one of
these gaps at once for the sizes it runs, but it does not finish (see Top
level).

Ingress contracts and proofs
----------------------------

Ingress drives three interfaces that other proofs rely on: the chunk headers
to the planner, the chunk buffer window inside ``sj_ingress``, and the piece
groups to the sequencer. Each has one checker under ``rtl/chk/``, written
through ``SJ_CONTRACT`` so that the same file is an assertion where ingress
drives the interface and an assumption where a unit receives it.
``rtl/chk/sj_ingress_contract_bind.sv`` binds the header and group checkers
into ``sj_top`` for both directions, and the window checker into every
``sj_ingress``, where the window signals are local.

Chunk header contract
~~~~~~~~~~~~~~~~~~~~~

``sj_hdr_contract`` watches the stream port as well as the header port. It
frames chunks the way the port does (a chunk starts with the first beat after
a chunk end, and ends on ``tlast`` or on the beat its byte count calls for)
and queues the header each chunk is owed. The number of owed headers is
exposed on ``hdr_pending``.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``hdr_after_its_chunk``
     - a header is taken only while a chunk is owed one, so never in the
       cycle of its first beat
   * - ``hdr_in_chunk_order``
     - the header taken is the oldest owed one, with the chunk's context,
       byte count and ``bad`` bit
   * - ``hdr_owed_bound``
     - at most ``HeaderQueueDepth`` headers are owed
   * - ``hdr_held_while_stalled``
     - a header that is not taken stays valid and unchanged
   * - ``hdr_bad_is_one_beat``
     - a ``bad`` header carries the beat width as its byte count, so its
       chunk is one beat
   * - ``hdr_bytes_in_range``
     - the byte count is 1 to 4096

Chunk buffer window contract
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sj_window_contract`` states what the repacker may rely on in the two window
entries it sees. A beat stays in the window until it is popped, and a beat
that stays moves down by the number popped with its data, failed bit and
chunk-end bit unchanged. Beats therefore reach the repacker once and in
order. Which beat of the stream each one is, and that fill beats after an
early ``tlast`` are zero and failed, is the transfer property of the
``ingress`` harness.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``window_keeps_unpopped``
     - the count never drops below the beats left after the last pop
   * - ``window_shifts_in_order``
     - a visible beat that was not popped shows next cycle in entry
       ``i - pop``, unchanged

The pop limits (at most the count, never three) are the repacker's side of
the interface. The ``ingress`` harness assumes them and the ``repack``
harness asserts them as ``pop_within_window``.

Piece group contract
~~~~~~~~~~~~~~~~~~~~

``sj_group_contract`` keeps, per context, the place in the context's stream
of the next byte that leaves, and exposes the place of every lane's first
byte on ``piece_place``. Idle groups count in a second stream of their own
context, because an idle chunk can arrive between a chunk that leaves open
bytes in the carry record and the chunk that completes them. It also keeps a
held-block flag per context and the framing of the current chunk.
``group_tracked`` is low for a context at or above ``NumCtx``, which the
checker does not follow.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``group_held_while_stalled``
     - a group that is not taken stays valid with the same flags, lanes and
       pieces
   * - ``group_lanes_from_zero``
     - lane 0 is valid and the valid lanes have no gap
   * - ``group_piece_sizes``
     - a piece holds 1 to 16 bytes, a held block 16 and a tail fewer, and
       only the last valid lane can hold a short piece
   * - ``group_hold_meets_tail``
     - in a context's stream (idle groups left out), the piece after a held
       block is its tail and every tail follows a held block
   * - ``group_chunk_framing``
     - ``chunk_first`` is set exactly on the group after a ``chunk_last``
       group, and the groups between keep the chunk's context
   * - ``group_out_last_once``
     - a chunk has at most one ``out_last`` piece, never a held block, and
       only a held block follows it in the chunk
   * - ``group_idle_no_pair``
     - an idle group carries no held block and no tail

Which byte each piece holds, and the per-piece flags against the segment
(``hold`` on the last full piece, ``tail`` on the short piece, ``out_last``,
``chunk_first``, ``chunk_last``, ``unit_begin``, ``tq_pop``, ``fail``), are
checked by the ``repack`` harness with a tracked byte. The seq proof can use
``piece_place`` to give each byte a place in its context's stream.

The ``ingress`` job
~~~~~~~~~~~~~~~~~~~

The existing job now also asserts ``sj_hdr_contract`` and
``sj_window_contract`` against the real port and chunk buffer. Two helper
assertions make the k-induction close: the owed headers equal the entries of
the header queue and the ingress register and are well formed, and the
window checker's copy of the last cycle's window equals the buffer's window
entries. The job keeps the package constants (a 64-entry buffer), which is
stronger for these two units than the short package, whose only change that
reaches them is an 8-entry buffer. The port runs with ``TweakSlot`` set and
the tweak generator's bubble request free, so every property holds with the
port closing at any time. ``nothing_enters_in_bubble`` asserts that the port
neither takes a beat nor inserts a zero beat in the cycle after a request,
and ``fill_held_by_bubble`` covers a zero fill that waits for one.

The ``repack`` job
~~~~~~~~~~~~~~~~~~

``formal/repack/sj_repack_fv.sv`` runs ``sj_repack`` at one lane and
``NumCtx`` 4 on the short package. The segments come from free inputs under
``sj_seg_contract`` and the window from free inputs under
``sj_window_contract``, both assumed, and the groups are checked by
``sj_group_contract`` (asserted). The harness gives every window byte an
address (beat number times 16 plus the byte lane), lays each segment over
those addresses from its chunk's first beat, and gives each segment's first
byte its place in the context's stream. One byte is tracked: it is chosen
when its beat first shows in the window, it is the only nonzero byte, and
the harness finds the segment that emits it. That is the segment that covers
it, or for a byte left in the carry record the next non-idle first segment of
the same context whose open bytes and own bytes complete the piece. We take
the open bytes from the segment (the plan), never from the carry record.

The segment contract needs the chunk headers the planner takes and the plan
record of each new I/O, which the repacker never sees. The harness drives
both from free inputs. Headers name a context below ``NumCtx`` and carry 1 to
64 bytes, or 16 when ``bad``. Plan records follow the intake rules of the
``planner`` harness (a unit of 16 to 48 bytes, an I/O of 1 to 128 bytes from
block ``j`` of its first unit, a layout that intake accepts unless the record
has failed) and are written only for a context whose I/O has ended. The
contract runs with ``ChunkDepth`` 2, so at most two chunks are between the
header port and their last segment.

A ``bad`` chunk whose header was taken before its context's plan record was
written needs no rule of its own. The segment contract keeps such an I/O
failed when its record had failed, as the planner does, and only for a
record that had not failed does it take the failed state from the next
segment (see Planner). Before that change the harness had to keep failed
records away from these chunks, because the contract then let the next
segment clear the failure of a record without a tail, and it asked for open
bytes that the repacker never carried. With the old contract and without
the rule, ``open_bytes_are_carried`` fails at step 4.

The transfer property says that the tracked byte leaves exactly once, in the
piece and lane of its emitting segment that the byte's position gives, at its
byte offset in that piece and at its place in the context's stream, with
the piece's byte count and flags and the group's flags as the segment asks,
and with ``fail`` when its beat failed. No other output byte is ever
nonzero, so a byte that is duplicated, moved or taken from the wrong beat
fails at once.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``no_stray_byte``
     - every nonzero output byte is the tracked byte at its expected spot
   * - ``byte_value``, ``byte_once``
     - the tracked byte leaves with its value, once
   * - ``byte_piece``, ``byte_group``
     - the piece's byte count, ``hold``, ``tail``, ``out_last`` and
       ``fail``, and the group's context, unit, ``fail``, ``idle``,
       ``chunk_first``, ``chunk_last``, ``unit_begin`` and ``tq_pop``
   * - ``byte_place``
     - the piece's place from ``sj_group_contract`` plus the byte offset is
       the byte's place in its context's stream
   * - ``pieces_in_segment_order``
     - groups leave in segment order, never crossing a segment, and each
       segment gives exactly the pieces its bytes call for
   * - ``open_bytes_are_carried``
     - a first segment's open bytes equal what the context's last chunk
       left in the carry record
   * - ``pop_within_window``
     - the repacker pops at most the beats its window shows

The proof has two parts. ``prove`` proves the group contract,
``pieces_in_segment_order``, ``order_depth``, ``open_bytes_are_carried`` and
``pop_within_window`` without a bound, by k-induction of depth 2, and
``prove_byte`` checks the six assertions on the tracked byte for 7 cycles
from reset. Each task removes the other's assertions with ``chformal``, so
together they check every assertion. Because a header must be taken a cycle
before its chunk's first segment, the first segment reaches the repacker at
step 2 and its first group leaves at step 4.

The induction rests on helper assertions (``Helpers`` set to 1), each proved
like any other assertion. We keep the last two segments taken, each with
its window address, its place in the context's stream and three marks of the
segments ahead of it in its chunk (a piece, ``last_piece`` and
``out_last``). The order queue keeps each segment with pieces still to
leave, numbered so that queued segments carry consecutive numbers. The
helpers then say that:

* the repacker's segment register, waiting segment, shift and byte count
  match the newest segments and the window count, and a chunk starts on a
  beat of its own
* every kept or queued segment is one that the segment contract can send: a
  held block is a full piece, a tail is the short piece after it, only a
  chunk's last segment can carry bytes over, and the marks ahead in the
  chunk agree with the contract's ``*_seen`` flags
* the carry after the newest segment of each context is what the next
  first segment of that context opens with (the carry per segment in
  flight)
* each context's place in the segment contract stays on its I/O's layout.
  The harness keeps the unit and the unit offset where the I/O ends, and the
  bytes left must be those up to that end. The place in the middle of a
  chunk is at a unit start, and the I/O is still open and has not failed
  unless it has a tail
* both pieces in the output skid are the pieces that the queue's head
  segments give at the head's count of pieces taken, and the group
  contract's framing, ``out_last`` flag and held-block flag of every context
  follow from the pieces taken, those in the skid and those the repacker
  still owes, up to the segment contract's place (a context's held block is
  open while its place is past the block and before the unit's end)

The tracked-byte helpers of the skid are left out of ``prove``
(``ByteHelpers`` set to 0). The ``induct`` task (not a default task) keeps
them and does not close, because the byte's way through the window and the
carry record has no helper yet (see What is not covered).

Two cover statements show what the bounded part reaches.
``interleaved_tail`` is a tail of one I/O taken after a group of another
I/O's context that came between it and its held block, both groups neither
idle nor failed. It is reached at step 6, so the 7 cycles of ``prove_byte``
include two interleaved I/Os with a stealing tail on the group interface.
``carried_after_other_chunk`` is a carried byte completed in a later chunk
of its context after another context's chunk, also at step 6.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Job and task
     - Unit and size
     - Engine
     - Result
     - Wall time
   * - ``ingress``, ``prove``
     - ``sj_ing_port`` and ``sj_ing_cbuf``, one lane, package constants,
       with the header and window contracts asserted
     - k-induction, depth 3
     - pass, unbounded
     - 3 min 27 s (1 min 14 s CPU). The job without the contracts took
       2 min 59 s (1 min 13 s CPU) on the same loaded machine.
   * - ``ingress``, ``cover``
     - as above
     - ``smtbmc bitwuzla``, depth 14
     - pass, all four covers reached by step 7
     - 9 s
   * - ``repack``, ``prove``
     - ``sj_repack``, one lane, ``NumCtx`` 4, short package, segment and
       window contracts assumed, all but the tracked-byte assertions, with
       the helpers that do not follow the byte
     - k-induction, ``smtbmc bitwuzla``, depth 2
     - pass, unbounded
     - 2 min 40 s
   * - ``repack``, ``prove_byte``
     - as ``prove``, the six tracked-byte assertions only, no helpers
     - ``smtbmc bitwuzla``, depth 7
     - pass, bounded at 7 cycles from reset (steps 0 to 6)
     - 53 s
   * - ``repack``, ``cover``
     - as ``prove_byte``, all assertions
     - ``smtbmc yices``, depth 16
     - pass. A held block and its tail in one chunk and a tracked byte in a
       tail are reached at step 5. A carried byte completed in a later
       chunk of its context after another context's chunk, and a tail
       taken after a group of another I/O that came after its held block
       (``interleaved_tail``), are reached at step 6.
     - 3 s
   * - ``repack``, ``control``
     - as ``cover``, with the first two bytes of every piece swapped in a
       copy of ``sj_repack``
     - ``smtbmc bitwuzla``, depth 14
     - pass, the expected failure of ``byte_value`` and ``no_stray_byte``
       at step 4
     - 1 s
   * - ``repack``, ``induct`` (not a default task)
     - as ``cover``, with every helper
     - k-induction, ``smtbmc bitwuzla``, depth 2
     - did not close. The base case passes, and the induction step fails on
       ``byte_once`` and ``byte_piece``, for lack of helpers on the tracked
       byte in the window and the carry record.
     - 10 s
   * - ``repack``, ``prove2`` (not a default task)
     - as ``cover`` at two lanes
     - ``abc bmc3``, depth 5
     - pass, bounded at 5 cycles from reset (steps 0 to 4), which reach only
       the first groups of a chunk
     - 14 s
   * - ``repack``, ``cover2`` (not a default task)
     - as ``cover`` at two lanes
     - ``smtbmc yices``, depth 12
     - pass, the four covers reached by step 6
     - 3 s

The four default tasks of ``repack`` took 3 min 39 s together with one
engine at a time (``sby -j 1``), on a machine with two layout runs at a load
average of about 12. The times above are each task's share of that run.
An earlier run of ``prove`` alone took 2 min 36 s. The task uses
``bitwuzla`` because ``yices`` took about three minutes for an induction
step that ``bitwuzla`` decided in about 20 seconds with nearly the same
helpers.

The contract checkers were bound in the small top-level build and passed
the tests ``roundtrip``, ``cts_roundtrip``, ``chunk_any_byte``,
``new_io_after_carry``, ``interleave``, ``cts_interleave``, ``errors``,
``cts_errors``, ``cts_tails`` and ``short_units``. With the segment contract
that keeps a failed record failed, the small build passed ``roundtrip``,
``cts_roundtrip``, ``random_start``, ``bad_chunk_in_steal`` and ``errors``,
and the large build ``roundtrip`` (seed 1), with every contract bound.

What is not covered
~~~~~~~~~~~~~~~~~~~

The tracked byte is checked for 7 cycles from reset only. That bound reaches
the carried byte of the hard case, a held block with its tail and two
interleaved I/Os with a stealing tail, but not a long chunk, a full window
at the time of a carry, or a carry record write that waits behind a full
write buffer. Step 7 did not finish within 5 minutes on the loaded machine.

For an unbounded check of the byte, ``induct`` would need helpers that place
the tracked byte in the window contract's copy of the window (and its failed
bit), in the carry record (the write buffer entries, the RAM word and the
held read), and say that every other byte there is zero. The carry record
keeps stale bytes past a context's open bytes, so the helper for it has to
cover only the bytes below the carry that the record holds for that
context, which lags the harness's carry by the segments in flight.

Besides the contracts, the harness keeps these rules of its own, which no
contract states: headers of contexts below ``NumCtx`` with at most 64
bytes, plan records written as intake writes them and only once the
context's I/O has ended, at most two chunks in the segment contract, and the
window addressing. Chunks of the window start on a beat of their own, and a
chunk's beats are the ones its segments' bytes call for. Ingress asserts
this only in simulation (``sj_ingress_chk``), because the window contract
does not see the headers. The piece ``fail`` bit is checked in one direction
only: a piece holding a byte of a failed beat has it set.

The group contract does not promise that no idle group of a context comes
between its held block and the tail, because a bad chunk of that context can
arrive there.

The induction runs at one lane. At two lanes ``prove2`` checks every
assertion for 5 cycles only, which reach just the first groups of a chunk.

Descriptor intake
-----------------

Intake (``sj_ctx_intake``) takes one descriptor at a time. It copies the
descriptor off the port, asks the scope resolver for the namespace entry,
registers the entry, and checks the descriptor against it over three
cycles. For a unit
size that is not a multiple of 16 it then reduces the I/O end modulo the
unit size, one bit a cycle over ``IoBytesW + 1`` bits. ``desc_ready`` comes
from a flop and rises only once the checks are done and the record and
first-tweak registers are free. An accepted descriptor sets its context's
busy, direction and setup-pending bits, and its plan record waits in one
register until the planner of its direction takes it.

Contract
~~~~~~~~

``sj_plan_contract`` covers what intake hands the two planners: the record
port ``intake_plan_wr_*`` and the bits ``intake_plan_busy``,
``intake_plan_dir`` and ``intake_plan_pending``. It also watches the
descriptor port, the namespace lookup, setup done and the two frees from
egress, because the records and bits are stated in terms of them. A
descriptor is accepted at its handshake unless its context is at or above
``NumCtx``, its byte count is 0, or its context is busy and not freed in
that same cycle. Intake shows the descriptor's namespace on the lookup port
from the descriptor's second cycle, and the resolver answers a cycle later,
so the contract takes the entry on the port in the descriptor's third cycle
as the one the checks use. From the descriptor and that entry it works out
the whole record, including the failed bit, with the checks of
"Descriptors" in the interface description. The end ``e`` of the I/O in its
last unit is ``1 + (16 j + bytes - 1) mod u``.

For example, take a namespace of 40-byte units (two full blocks and an
8-byte tail) and a descriptor that starts at block 1. With 64 bytes the I/O
ends 80 bytes after the start of its first unit, so ``e`` is 40, the end of
the second unit, and the record has ``steal`` set and is not failed. With 56 bytes ``e`` is 32. The
I/O would end right after the held block of its last unit, so the record is
failed (a split stealing pair, code 3) and ``steal`` is clear.

.. list-table:: Plan record contract (``sj_plan_contract``)
   :header-rows: 1

   * - Property
     - Meaning
   * - ``plan_lookup_ns``
     - from the descriptor's second cycle on the port, the lookup names its
       namespace
   * - ``plan_checks_before_handshake``
     - the handshake comes no earlier than the descriptor's fourth cycle,
       after the entry has been read
   * - ``plan_busy_bits``, ``plan_dir_bits``, ``plan_pending_bits``
     - the bits are 0 after reset. An accept sets its context busy,
       setup-pending and in the descriptor's direction. A free clears busy
       and setup done clears pending, and an accept in the same cycle wins.
       Nothing else changes them.
   * - ``plan_write_owed``
     - a record is shown on the port of the descriptor's direction, and on
       no other, from the cycle after each accept until the planner takes
       it, and at no other time
   * - ``plan_write_one_at_a_time``
     - an accept comes only while no record waits or the waiting one is
       taken in that cycle, so every accepted descriptor gets exactly one
       write
   * - ``plan_write_ctx``, ``plan_rec_of_desc``
     - context, namespace, unit, block and byte count are the descriptor's
   * - ``plan_rec_of_entry``
     - unit size and epoch are those of the entry the checks used
   * - ``plan_rec_start``
     - ``unit_left`` is the unit size less ``16 j``, with no open bytes, the
       unit not begun and ``io_first`` set
   * - ``plan_rec_failed``
     - ``failed`` is set exactly when one of the checks fails
   * - ``plan_rec_steal``
     - ``steal`` is set exactly when the unit size is not a multiple of 16
       and the record has not failed

Every field is compared with the value worked out at the accept, so a
record that waits for its planner holds. A refused descriptor changes no
bit and writes no record. A planner that assumes the contract gets one
record per accepted descriptor, and one whose layout intake accepts unless
it has failed. Note that a failed record can carry any unit size, 0
included, when the namespace was never committed.

The contract is bound with ``Assume`` 0 into ``sj_top`` by
``rtl/chk/sj_plan_contract_bind.sv``. One instance covers both directions,
since intake has both record ports.

Harness
~~~~~~~

The harness ``formal/intake/sj_intake_fv.sv`` runs intake at ``NumCtx`` 4
and ``NumNs`` 2 and asserts the contract. Reset is asserted in the first
cycle only. The host holds each descriptor on the port, unchanged, until its
handshake, as the interface description requires. Every other input is free
in every cycle: the descriptor fields, the namespace entry, setup done, the
two frees and the ready of the two record ports and of the first-tweak
port. A free entry in every cycle includes any commit or disable that meets
a descriptor. The contract states the checks for any entry, so the harness
needs no rule of the register side, not even the commit check that keeps a
unit size between 16 and 2^24 bytes.

The job runs on a copy of the package with narrower byte counts
(``IoBytesW`` 12, ``UnitBytesW`` 12, ``BlockIdxW`` 7), made with
``formal/intake/sj_pkg_narrow.sed`` and checked with ``grep -c``. The copy
keeps the package's ratios. ``16 j`` fills the unit size field but for its
top bit, and the end sum ``16 j + bytes - 1`` fits ``IoBytesW + 1`` bits,
so the remainder divides 13 bits by 12 instead of 33 by 25. At the
package widths the proof does not finish (see Results). The short package of the data path
jobs does not suit intake. Its 14-bit byte count beside the 20-bit block
index lets ``16 j + bytes - 1`` overflow the 15-bit end sum for ``j``
above 1024, and intake then checks the wrong end. With the package
constants the sum cannot overflow, because ``16 j`` is below 2^24 and the
byte count below 2^32.

For the k-induction the harness ties intake's flops to the contract's state
with helper assertions, proved with the rest:

* the sequence state against the contract's count of the descriptor's
  cycles, the copied descriptor against the port, and ``desc_ready`` only
  in the offer state with the record and first-tweak registers empty
* the registered entry, from the compare state on, and every flop of the
  compare stage against the descriptor and the entry the contract took
* in the divide state, the step below ``IoBytesW + 1``, the remainder equal
  to the bits of ``16 j + bytes - 1`` shifted out so far modulo the unit
  size, and the shift register equal to the bits still to come. After the
  divide the remainder is that of the whole sum, and the two end flags
  follow from it.
* the record of the decision stage equal to the contract's expected record,
  and the record register equal to the write the contract owes

Results
~~~~~~~

The three default tasks ran two at a time on the shared machine while two
layout runs were under way, and the whole job took 1 min 49 s. A task's time
is that of its engine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``prove``
     - ``smtbmc bitwuzla``, k-induction depth 3
     - pass, unbounded
     - 1 min 48 s
   * - ``cover``
     - ``smtbmc yices``, depth 30
     - every cover reached, the hard case at step 27
     - 3 s
   * - ``control``
     - ``abc bmc3``, BMC depth 24
     - the expected failure of ``plan_rec_failed`` and ``plan_rec_steal``
       at step 22
     - 18 s
   * - ``prove_package`` (not a default task)
     - as ``prove``, on the package itself
     - did not finish. The base case passed, and the solver ran out of
       memory in the induction step under a 3 GB limit.
     - stopped after 8 min

A failed record and a record on the read port are written at step 7, a
descriptor is accepted in the cycle its context is freed at step 12, a busy
context is refused at step 13, and a stealing record is written at step 21.
The hard case (``interleaved_steal``) is the record of a second context,
written at step 27 while the first context, whose record was a stealing
one, is still busy. The control task runs without helpers on a copy of
intake whose end check reads ``rem_end > held_last_q`` instead of ``>=``, a
``sed`` edit checked with ``grep -c``. That copy accepts an I/O that ends
right after its last unit's held block, like the 56-byte descriptor of the
example above.

The hard part at the package widths is the remainder. A separate check
that a shift-subtract over 33 bits gives the remainder modulo a 25-bit unit
size, with nothing else in the model, did not finish in 5 minutes with
``smtbmc bitwuzla`` either. At 13 and 12 bits the whole induction takes two
minutes.

With the contract bound, these top-level tests pass in the small build:
``roundtrip``, ``cts_roundtrip``, ``scopes``, ``random_start``,
``short_units``, ``errors``, ``recommit_in_flight``, ``interleave``,
``cts_errors``, ``first_beat_after_desc``, ``reset_mid_traffic``,
``cts_interleave``, ``new_io_after_carry`` and ``cts_tails``. The large
build passes ``roundtrip``. To see that the bound instance checks, we built
the small build once with a copy of intake that writes every record with
``io_first`` clear, and ``roundtrip`` then stopped on ``plan_rec_start``.

Not covered
~~~~~~~~~~~

The proof runs at ``NumCtx`` 4, ``NumNs`` 2 and the narrowed byte counts
above, with reset in the first cycle only. Intake sizes every field and the
number of divide steps from the package, so the package widths run the same
logic on wider values, but that proof does not finish. The first-tweak request and the
refusal and error reports are not part of the contract. ``sj_ctx_chk``
checks some of them in simulation, and the ``tweak`` job takes the
first-tweak requests by rules of its own. The contract pins the cycle in
which the checks read the namespace entry, so a change of that cycle must
change the contract too.

No job assumes the contract yet. The ``planner`` and ``repack`` harnesses
could instantiate it with ``Assume`` 1 in place of their own record rules,
with the descriptor port, the lookup, setup done and the frees as free
inputs and the context bits and record port driven by free values that the
contract then fixes. They would keep two rules of their own, since the
contract does not give them: a context of the harness's direction is freed
only once its I/O has ended, which is egress's side, and the I/O and unit
sizes are kept small. A planner proof would also meet failed records with
any unit size, and the remainder of the contract, which is why the same
narrowed package would help there.

Planner
-------

The ``planner`` job checks one planner (``sj_planner`` with ``sj_planner_seg``
and ``sj_planner_count``, encrypt direction) at ``NumCtx`` 4 on the short
package. The harness ``formal/planner/sj_planner_fv.sv`` drives the chunk
header port, the context bits, the plan record of each accepted descriptor and
the ready of the three output ports freely, and asserts the segment and egress
header contracts on the outputs. The chunk headers are constrained by the
ingress header contract ``sj_hdr_contract`` with ``Assume`` set to 1. Its
stream port inputs are free inputs of the harness that only the contract
sees. The segment port is qualified as in ``sj_top``, so a segment that
waits for its egress header leaves only once that header has been taken.

Contracts
~~~~~~~~~

Both contracts follow each context's place in its I/O. The segment contract
starts a context from the plan record that intake writes for it
(``intake_plan_wr_*`` into the planner of the direction), takes the chunk
headers the planner accepts in order, and moves the place on with every
segment. The place holds the bytes left in the I/O and in the current unit,
the open bytes of an incomplete block or tail, the unit number, and whether
the I/O has failed, has a tail, has begun its unit or is still in its first
unit. From these the contract works out every field of the segment on the
port, and from the segments the bytes each chunk brings to egress. The egress
header contract takes that count from the segment contract's outputs, so the
two are bound together.

A chunk belongs to its context's I/O when the context has bytes left and the
header is not ``bad``. A chunk whose header was taken before its context's
plan record was written can go either way in the planner (see "Descriptors"
in the interface description), and for such a chunk the contract follows the
segment's ``idle`` bit. When that chunk is ``bad`` and the planner counted it,
the I/O fails, which the contract cannot see. The planner only ever sets the
record's failed bit, so an I/O whose record has failed stays failed, and for
any other I/O the contract takes the failed state from its next segment.

.. list-table:: Plan segment contract (``sj_seg_contract``)
   :header-rows: 1

   * - Property
     - Meaning
   * - ``seg_has_chunk``, ``chunks_bounded``
     - a segment belongs to a chunk whose header was taken, and at most 8
       chunks are between the header port and their last segment
   * - ``seg_own_ctx``, ``seg_chunk_first``, ``seg_chunk_last``
     - segments leave in chunk order with their chunk's context, and
       ``chunk_first`` and ``chunk_last`` mark exactly a chunk's first and
       last segment
   * - ``seg_bytes_in_place``, ``seg_not_empty``
     - a segment runs to the end of its unit or of the chunk, whichever is
       first. Without a tail, bytes of the next unit that complete no block
       are folded in. The ``seg_bytes`` of a chunk add up to its header's
       ``bytes``, and none is 0.
   * - ``seg_idle``
     - ``idle`` is set exactly on a chunk outside its context's I/O or with a
       ``bad`` header, which is then one segment of the whole chunk with
       ``flush`` and ``fail``
   * - ``seg_open``
     - ``open_bytes`` is the context's open bytes on a chunk's first segment
       and 0 otherwise
   * - ``seg_unit``
     - ``unit`` is the number of the unit the segment starts in (not checked
       on idle chunks and on the rest of an overrun after a tail)
   * - ``seg_flush``, ``seg_hold``, ``seg_tail``
     - ``flush`` at the I/O end and at the end of every unit with a tail.
       ``hold`` on the segment in which the unit's last full block
       completes, ``tail`` on the segment that ends the unit. An overrun that
       finds a held block is cut as the tail and the rest, both failed.
   * - ``seg_unit_begin``, ``seg_tq_pop``
     - ``unit_begin`` on the segment with the unit's first piece, ``tq_pop``
       on it unless the unit is the I/O's first or the I/O has failed
   * - ``seg_fail``
     - ``fail`` as the I/O stands: failed at intake, after a ``bad`` chunk,
       an overrun or a unit past 2^64 - 1
   * - ``last_piece_*``
     - ``last_piece`` is on the last segment of the chunk that emits a piece,
       or on its last segment when none does
   * - ``out_last_*``
     - ``out_last`` is on the last segment with a piece that reaches egress
       (a held block does not, a tail does), and on none when the chunk has
       no such piece
   * - ``seg_held``
     - a segment that was not taken is offered again unchanged

.. list-table:: Egress header contract (``sj_eg_hdr_contract``)
   :header-rows: 1

   * - Property
     - Meaning
   * - ``eg_hdr_held``, ``eg_hdr_nonzero``
     - a header that was not taken stays, and ``bytes`` is never 0
   * - ``eg_hdr_before_chunk``, ``eg_hdr_of_chunk``,
       ``eg_hdr_of_late_chunk``
     - every chunk whose egress count is nonzero has one header, in chunk
       order, with the chunk's context, the count and ``io_end``. It is
       taken no later than the chunk's first segment, except for a chunk
       of a stealing I/O that lies within its I/O, is not ``bad`` and runs
       past the end of the unit it starts in, whose header may come later.
       The count is the sum over the chunk's segments of the bytes its
       pieces bring to egress: every full piece, the short piece on
       ``flush``, less a held block, plus 16 for the recombined block with
       a tail. ``io_end`` is set when the chunk ends
       or overruns its I/O.
   * - ``eg_hdr_late_offered``
     - once a chunk's header has been owed for 10 cycles since the chunk's
       first segment, the port offers a header until that one is taken
   * - ``eg_hdr_no_extra``, ``eg_hdr_owed_bound``
     - no more headers are taken than chunks are in flight, and at most 8
       chunks wait for a late header

A receiver uses the contracts with ``Assume`` set to 1. The repacker proof
drives the segment contract's header and plan record inputs from its own
harness, and the intake rules of the ``planner`` harness tell it which plan
records to allow. The egress proof has no segments beside it, so it sets the
egress header contract's ``Chunks`` parameter to 0, which keeps only
``eg_hdr_held`` and ``eg_hdr_nonzero``. Otherwise it would have to run the
segment contract too, with free segments, to drive the chunk inputs.

The segment contract gives the repacker, per segment, the bytes of the chunk
it consumes (``seg_bytes``), the pieces it emits
(``(open_bytes + seg_bytes) / 16`` full ones and a short one on ``flush``),
and which piece is held, which is the tail and where ``out_last`` and
``last_piece`` go. Both contracts are bound as assertions into both planners
of ``sj_top`` by ``rtl/chk/sj_planner_contract_bind.sv``. The unit-level
cover statements stay in the harness.

What the proof assumes
~~~~~~~~~~~~~~~~~~~~~~

The chunk headers are assumed through ``sj_hdr_contract``, the contract that
the ``ingress`` job asserts. A header is taken only after its chunk has
started on the stream port and in the order of the chunks there, stays on
the port until it is taken, and carries 1 to 4096 bytes, or 16 when ``bad``.
At most four headers are owed. The context is any 8-bit value, so contexts
at and above ``NumCtx`` reach the planner too.

Descriptor intake is not part of the job, and its plan records are still
written by harness rules, not by a contract. The harness writes a plan record
the way intake does: a unit size of 16 to 48 bytes, an I/O of 1 to 128 bytes
from block ``j``, units 0 to 255 and either a failed record (no tail) or one
whose layout intake accepts, which ends on a block boundary before its last
unit's held block or at the end of a unit. A context becomes busy with its
descriptor, is setup-pending for a free time, and is freed once its I/O has
ended (at any time for the other direction). The ready inputs are free.

The plan record contract of intake (``sj_plan_contract``) was not assumed
here. It allows any unit size the namespace entry holds, any unit number and
any I/O length, and it states the end of the I/O as a remainder modulo the
unit size over the whole byte span, all of which would make every step of
the planner proof much harder. Nor does it say that this direction frees a context only
after its I/O has ended, which the harness needs and which comes from
egress, not from intake.

Results
~~~~~~~

The job has three default tasks. ``bmc`` checks both contracts for 9 cycles
from reset (steps 0 to 8) with ``abc bmc3``. It took 19 min 50 s, all but
21 s of them in frame 8, beside layouts, synthesis and top-level tests, so
the task has a 2,700 s limit instead of the 900 s of the other two tasks.
Step 8 is the first step in which a ``tq_pop`` segment can leave, so the
bound includes the second unit of an I/O, a held block, a failed tail
segment (the overrun cut) and a late egress header, but not two
interleaved I/Os with a stealing tail. ``cover`` reaches, within 14
steps, a chunk with two units (step 6), a header with ``io_end`` (step 6), a held block and an overrun cut after a
held block (step 7), a ``tq_pop`` segment and a late header taken after its
chunk's first segment (``late_hdr``, both step 8) and the hard case. There a
chunk's segment holds a block, then a chunk of another context's I/O
passes, and then the first context's next chunk brings nothing but the
tail. The tail's segment is taken at step 9 (``tail_leaves``), and
``tail_after_other`` sees it a step later. ``control`` runs on a copy of
``sj_planner_seg`` whose segments never carry ``hold``, checks steps 7 to 11
only, and fails ``seg_hold`` at step 7 as expected. The cover took 9 s and
the control a few seconds.

Two interleaved I/Os with a stealing tail therefore reach the segment port
at step 9 at the earliest, and a bounded proof that includes them needs 10
cycles from reset. The proof has 9, so it does not meet the release target
in its bounded form.

Deeper BMC
~~~~~~~~~~

From frame 8 on every frame costs roughly ten times the one before, and
narrowing the harness does not change that. We ran the set-ups below from
copies of the job outside the repository, with ``abc bmc3`` unless the table
names another engine, and stopped each run in its last frame. They ran on
the planner that worked out a stealing chunk's egress count before its
first segment, when the tail reached the port two steps later than now. The narrowed
widths are package edits on top of the short package: unit numbers of 10
bits and unit sizes of 14 bits. The smallest set-up also has unit sizes of 9
bits, chunk sizes of 7 bits (at most 64 bytes) and I/O byte counts of 8
bits. None of these drops a value the harness can produce, apart from chunks
above 64 bytes.

.. list-table::
   :header-rows: 1

   * - Set-up
     - Frame 8
     - Frame 9
   * - the job
     - 66 s
     - not done after 14 min (an earlier run)
   * - narrowed widths
     - 54 s
     - not done after 2 min 20 s
   * - narrowed widths, ``smtbmc bitwuzla``
     - 38 s
     - not done after 3 min
   * - narrowed widths, ``NumCtx`` 2
     - 21 s
     - not done after 2 min
   * - narrowed widths, ``NumCtx`` 2, every ready input held high
     - 13 s
     - not done after 1 min 50 s
   * - smallest widths, ``NumCtx`` 2, headers of contexts 0 and 1 only and
       never ``bad``, one unit size (24 bytes), every ready input held high
     - 3 s
     - 21 s
   * - as the last, without the egress header properties
     - 2 s
     - 10 s, and frame 10 in 116 s

With the narrowed widths at four contexts, these changes made no real
difference to frame 8: chunks of at most 64 bytes (54 s), plan records whose
byte count is computed from the units instead of constrained (76 s), one
unit size alone (30 s), and the smallest widths (36 s). In the last set-up
of the table, zero start values for every flop without a reset left frame 9
at 11 s, and plain header port rules in place of
``sj_hdr_contract`` made it slower (25 s). ``abc pdr`` on the narrowed widths
had given up on 19 properties in frame 7 when we stopped it after 2
minutes. Even the narrowest set-up, which no longer checks
backpressure, bad chunks or more than one unit size, would need hours for
step 12 at this rate. On the present planner the tail comes at step 9, and
the missing step is still out of reach for BMC at this rate.

The SMT solvers stall at the same step. In earlier runs of the job
``smtbmc yices`` checked steps 0 to 7 in a few seconds, while in step 8
``smtbmc boolector`` sat for 5 minutes and ``smtbmc --syn yices`` for 11
minutes before we stopped them. Neither the segment properties alone nor
the egress header properties alone got through step 8 in a minute. With the
harness's earlier header rules ``smtbmc yices`` did not finish step 8 in 34
minutes and ``smtbmc bitwuzla`` sat in it for 4 minutes.

Induction
~~~~~~~~~

The proof is not unbounded. Two attempts at k-induction (``smtbmc yices``,
depth 2) were made with helper assertions, and neither closed. The first
tied every chunk between the header port and its last segment to one stage
of the planner in the order of the segment contract's chunk queue: the
header skid entry, the read, hold and cut stages and the segment queue, with
their contexts, byte counts and the bytes still to come, and the egress
headers in the queue and ahead of their segment to the egress header
contract's count. The induction then failed on ``seg_unit_begin`` of a
segment that had waited in the segment queue. The second added the plan
records: the youngest write-buffer entry over the RAM word, the held read of
the record buffer, and the records of the hold and cut stages equal to the
context's place when no segment of the context is between the cut stage and
the port. It failed on ``seg_chunk_last`` and ``seg_bytes_in_place`` for a
segment that came out of the queue, and several of the structural helpers
were not inductive either. The helpers were checked from reset for two steps
only, and neither set is in the job. Helpers of the first kind (every chunk
tied to its stage), used as lemmas for ``smtbmc yices`` in the last set-up
of that table, held through step 9 but did not speed it up (step 9 in 38 s,
step 10 not done after 2 minutes). K-induction at depth 3 of the framing
properties alone (``seg_has_chunk``, ``chunks_bounded``, ``seg_own_ctx``,
``seg_chunk_first``, ``seg_held``) with these helpers did not close either.
The contract ends a chunk where its own place says the chunk ends, not on
the segment's ``chunk_last``, so without the place invariant the induction
finds a ``chunk_last`` segment that the contract does not take as the last
one, and its chunk queue falls out of step with the planner's stages. The
framing properties therefore cannot be proved apart from the places.

The invariant these attempts lack is that every segment in the segment queue,
and the next segment of the cut stage, is the one the segment contract
expects from the context's place moved on over the segments ahead of it, and
that the record of the cut stage is that moved-on place. The contract works
out the expected segment and the next place only for the segment on the
port, so the harness would need that logic as a function it can apply up to
four times. A second invariant is needed for the egress header of a chunk
that is cut in part: its count must equal the bytes already counted plus
what the rest of the chunk will bring, which for a chunk of a stealing I/O
is the result of ``sj_planner_count``. With these the per-context records
can then be tied to the places as in the second attempt.

A way around the function that we have not tried is a second copy of both
contracts on the inputs of the segment and egress header queues, asserted
there, with the place of each queued segment's context stored beside the
queue entry. The cut stage's record is then tied to the second copy's place
without any segments in between, and the port contract's place to the copy
stored with the queue's head. The stored places must follow a plan record
written while a context's last segments still wait in the queue. The second
copy alone holds for 8 cycles from reset (steps 0 to 7) in a copy of the
harness, and its frame 8 did not finish in 7 minutes.

In the top-level builds both contracts are asserted in both directions. All
46 tests of the small build in the test list pass with them (seed 1), and so
do roundtrip, cts_roundtrip, cts_errors, scopes, cts_interleave and
interleave in the large build. The first runs found two places where the
contract asked more than the interface gives (the unit of an overrun's rest,
and a unit past 2^64 - 1) and no fault in the planner.

Not covered
~~~~~~~~~~~

- descriptor intake and its plan record (the harness writes the record)
- the decrypt planner, which differs only in the direction it classifies
  and puts in tweak requests
- I/Os above 128 bytes and unit sizes above 48 bytes
- a unit past 2^64 - 1 (the harness starts I/Os at units 0 to 255), which
  only the top-level ``scopes`` test reaches
- anything past 9 cycles from reset in the proof, and so two interleaved
  I/Os with a stealing tail (10 cycles)

Sequencer
---------

The ``seq`` job proves one direction's sequencer on its own, cut at its
interfaces. The harness ``formal/seq/sj_xts_seq_fv.sv`` instantiates
``sj_xts_seq`` (with ``sj_seq_unit``, ``sj_seq_steal`` and ``sj_seq_exit``
inside), ``sj_lane_feed`` and the cut lane of the top-level proof, so the
real ``sj_lane_ctl`` pipeline carries every request with the two-mask XOR
cipher.
It runs at ``NumCtx`` 4, ``NumNs`` 2 and one lane on the short package, and at
two lanes in the tasks whose names end in ``_l2`` (see Two lanes). At one lane
the write sequencer runs with ``TweakSlot`` set, as in the small build, so a
free tweak encryption can take lane 0 in any cycle, and the write port's
bubble request, which only keeps stage 2 from planning an issue into the
slot it makes, is free as well. Everything the sequencer
receives is an input of the harness: piece groups, tweak queue entries, tweak
record initialisations, key read responses, namespace state, the recombined
block offer and both kinds of credit.

Tracking
~~~~~~~~

We follow one piece, picked by its context and its number in that context's
stream (``track_ctx``, ``track_index``), and one byte of it, its byte 0,
which holds a free nonzero value while every other input byte is zero. The
sequencer never moves bytes inside a block (every data step is an XOR, a
zero or a whole-block select), so byte 0 stands for any byte. Counting
pieces instead of bytes keeps adders out of the solver, and byte places
follow because every piece is also shown to keep its byte count. Output
piece ``k`` of a context must be input piece ``k``: same byte count, same
``hold`` and ``tail``, ``chunk_last`` equal to the input's ``out_last``, the
fail bit kept, and byte 0 as in this table.

.. list-table::
   :header-rows: 1

   * - Piece as it leaves
     - Byte 0
   * - failed
     - zero
   * - ``tail``
     - ``P``, the tail's bytes as they came in
   * - any other
     - ``P xor 0x5a``
   * - ``recomb``
     - the accepted offer ``R xor 0x3c``, checked on all 16 bytes

Every tweak in the harness is the constant zero. The cut cipher cancels a
tweak (``E(P xor T) xor T`` is ``P xor mask`` for any ``T``), so a zero
tweak loses nothing the cut cipher could show, and it keeps 128-bit tweaks
out of the solver. A tweak paired with the wrong block is left to the
top-level tests, which compare every ciphertext with OpenSSL.

Contracts
~~~~~~~~~

The job asserts both contracts the sequencer drives. They are also bound,
as assertions, into both directions of ``sj_top`` by
``rtl/chk/sj_seq_contract_bind.sv``.

``sj_lane_contract`` sits between the lane inputs (after ``sj_lane_feed``,
so a tweak encryption counts) and the lane outputs. Its owner is the lane,
so the sequencer's proof asserts it on the real ``sj_lane_ctl``.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``leaves_on_time``
     - a lane output is valid exactly ``LaneLatency`` cycles after a valid
       input, and at no other time
   * - ``keeps_tag``
     - the output carries the tag its input had

``sj_piece_contract`` covers the finished pieces ``seq_cts_*``, which are
also the egress inputs ``seq_eg_*``. Its shadow state keeps, per context,
the byte place and the number of the next piece, whether a held block waits
for its tail, and the pieces out against the credits back. It gives a
receiving harness the place and number of each piece (``piece_place``,
``piece_index``; a recombined block gets those of its held block) and the
pieces outstanding.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``credit_bound``
     - pieces out, including this cycle's, less credits returned before
       this cycle on ``eg_seq_credit`` and ``cts_seq_credit``, never exceed
       ``EgressDepth``
   * - ``unknown_ctx_fails``
     - a piece of a context at or above ``NumCtx`` is failed and is no
       held block, tail or recombined block. Such pieces leave no mark in
       the shadow state.
   * - ``bytes_in_range``, ``one_kind``, ``hold_full``, ``tail_short``,
       ``short_fails``
     - 1 to 16 bytes, at most one of ``hold``, ``tail`` and ``recomb``,
       held and recombined blocks are full, a tail is short, and any other
       short piece is failed
   * - ``fail_is_zero``
     - a failed piece carries zeros
   * - ``hold_not_last``
     - neither a held block nor a recombined block carries ``chunk_last``
   * - ``hold_once``, ``tail_after_hold``, ``hold_meets_tail``
     - in each context's stream the piece after a held block is its tail,
       and a tail follows a held block
   * - ``recomb_after_tail``, ``nothing_before_recomb``
     - after a tail the next piece of the direction is the recombined block
       of the tail's context, and a recombined block comes only then
   * - ``recomb_gap`` (one lane)
     - the cycle after a recombined block is empty, for ``C_m``
   * - ``lanes_fill``, ``one_ctx``, ``recomb_alone``, ``recomb_lane_zero``,
       ``tail_ends_group`` (several lanes)
     - lanes fill from lane 0 with one context a cycle, a recombined block
       is alone on lane 0, and no piece follows a tail in its cycle
   * - ``no_plaintext`` (write direction)
     - the picked plaintext byte (``track_piece``, ``track_offset``,
       ``track_plain``) never leaves in a piece that is neither a tail nor
       failed. In a recombined block, offsets below the tail's byte count
       belong to the tail, the others to the held block.

A tail piece carries plaintext on purpose. It goes to the stealing unit,
and egress drops it. ``no_plaintext`` needs a cipher model, so the bound
instances tie ``track_valid`` low, and in simulation the top-level
scoreboard covers the data.

Results
~~~~~~~

Both directions prove without a bound by k-induction at depth 4 with
``smtbmc yices``. The first attempts did not finish. ``abc pdr`` on the
first harness, which followed a byte by its place, proved 14 of 26
properties and timed out after 15 minutes, and a second ``abc pdr`` run on
the piece-numbered harness was stopped after 6 minutes with 14 properties
proved. Plain
BMC (``abc bmc3``) needed 4 min 30 s for the first 17 steps. The helper
assertions, proved with the rest, tie the pipeline to the shadow state,
oldest piece first (the piece leaving, lane stages 1 and 0, stage 2, stage 1,
the ingress skid):

* credits held in the pipeline plus ``credit_q`` plus the pieces outstanding
  equal ``EgressDepth``, and the pieces outstanding equal the credits the
  harness still owes on both return paths
* the pieces of the tracked context in the pipeline account for the
  difference between its input and output counts, and the tracked piece, at
  whatever place it sits, carries its byte count, flags and byte 0 (as the
  block XOR the tweak beside it)
* in every context, held blocks and tails along the pipeline alternate from
  the contract's ``held_q`` to the harness's input state, and only a piece of
  an idle group stands between a held block and its tail (failed from stage
  2 on, and never a held block or a tail itself)
* a tail in flight implies ``wait_q``, no piece younger than it in the
  lanes, and the side register on its context
* the contract's ``due_q``, the open offer, the copied offer
  (``recomb_pre_q``) and the recombined block in the lanes agree with what
  the harness accepted
* the planned lane request (``lane_valid_q``, ``lane0_req_q``) agrees with
  stage 2 or the steal side, and the delay line follows the lane

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - ``enc_prove``
     - k-induction, depth 4
     - pass
   * - ``dec_prove``
     - k-induction, depth 4
     - pass
   * - ``enc_cover``, ``dec_cover``
     - ``smtbmc yices``, depth 20
     - every cover reached. A tracked byte leaves at step 7, a tail at step
       8, a recombined block at step 13, and the hard case at step 14: a
       held block ends its context's chunk, a chunk of another context
       follows, the tail opens its context's next chunk, and the tail
       (tracked, not failed) and then its recombined block leave.
   * - ``enc_zero_control``
     - ``smtbmc yices``, depth 16
     - expected failure. With the key failure no longer zeroing its piece,
       ``track_value_out`` fails at step 7.
   * - ``enc_steal_control``
     - ``smtbmc yices``, depth 16
     - expected failure. With stage 2 issuing while a tail waits, the
       helper ``wait_stops_issue`` fails at step 6.
   * - ``enc_plain_control`` (not a default task)
     - ``smtbmc yices``, depth 16
     - expected failure. With a recombined block leaving with the waiting
       tail's bytes, ``recomb_value_out`` fails at step 13. With the
       harness's value checks taken out, ``no_plaintext`` of the contract
       fails at step 14 instead.

Two lanes
~~~~~~~~~

The same harness runs at two lanes with ``-G Lanes=2``, as the large build
does. It instantiates one cut lane per lane, and ``TweakSlot`` is off in
both directions, because tweak encryptions have a lane of their own there.
Lanes fill from lane 0, so lane ``i`` of a group of the tracked context
holds that context's piece ``in_count_q + i``. The output side counts the
pieces of the tracked context over all lanes in lane order, and the
transfer assertions (``g_out[i].track_*`` and
``g_recomb[i].recomb_value_out``) are checked on every lane.

The helper assertions follow the one-lane pipeline one piece per stage, so
the harness leaves them out at two lanes (``g_helpers``), and the two-lane
tasks are BMC from reset. ``abc bmc3`` checks 15 cycles (steps 0 to 14) in
52 to 100 s for each direction over three runs, and each further step
costs about twice the one before. ``smtbmc yices`` needed 4 min 30 s for
step 14 alone. The bound reaches every two-lane cover, the hard case
included:

.. list-table::
   :header-rows: 1

   * - Cover
     - Step, both directions
   * - ``cover_piece_out``, ``cover_tail_out``
     - 7
   * - ``cover_all_lanes`` (an unfailed piece on each lane in one cycle)
     - 7
   * - ``cover_track_last_lane`` (the tracked piece leaves on lane 1)
     - 7
   * - ``cover_recomb_out``
     - 12
   * - ``cover_hard``, ``cover_tracked_hard``, ``cover_split_pair``
     - 14

The control ``enc_zero_control_l2`` applies the key failure bug of
``enc_zero_control`` at two lanes and fails ``g_out[0].track_value_out`` at
step 7. At one lane the non-default ``enc_plain_control`` still fails
``g_recomb[0].recomb_value_out`` at step 13 (85 s).

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - ``enc_bmc_l2``, ``dec_bmc_l2``
     - ``abc bmc3``, depth 15
     - pass, bounded at 15 cycles from reset
   * - ``enc_cover_l2``, ``dec_cover_l2``
     - ``smtbmc yices``, depth 20
     - every cover reached, at the steps above
   * - ``enc_zero_control_l2``
     - ``smtbmc yices``, depth 16
     - expected failure of ``g_out[0].track_value_out`` at step 7

The whole job, with its six one-lane and five two-lane default tasks, took
3 min 51 s with one engine at a time on the shared machine (load average 8
to 10). The two-lane tasks added 2 min 23 s, most of it in ``enc_bmc_l2``
(66 s in the engine) and ``dec_bmc_l2`` (52 s). Each two-lane cover took
about 11 s and the control 2 s.

The six one-lane default tasks took 77 s together with two engines at a
time, on the shared 8-core machine at a load average of about 20. The same tasks
with the plaintext control took 8 min 42 s at a load average of 30, where
the plaintext control alone needs about 3 minutes, because it must reach a
recombined block.

The bound checkers pass in the small build in these top-level tests:
``roundtrip``, ``cts_roundtrip``, ``cts_interleave``, ``interleave``,
``cts_key_contention``, ``cts_errors``, ``cts_tails``, ``errors``,
``egress_stall``, ``short_units``, ``reset_mid_traffic`` and
``zeroize_traffic``. A first version asserted that every piece names a
context below ``NumCtx``, which the ``errors`` test showed to be wrong: a
chunk for a context at or above ``NumCtx`` passes the data path as failed
pieces under its own number, as the interface description says. The
contract now allows that.

Not covered
~~~~~~~~~~~

* At two lanes the proof is bounded at 15 cycles from reset, because the
  helpers know the one-lane pipeline only. Beyond that, and at more than
  two lanes, the contract checkers cover the large build in simulation.
* Tweak values. Every tweak is zero, so a tweak paired with the wrong block
  is not seen. The top-level tests compare ciphertext with OpenSSL.
* The key check, namespace check and record failure paths are free, so the
  proof shows that a piece which fails leaves as zeros with the fail bit,
  but not that a piece fails when it must (for example on a closed slot).
  The top-level tests and ``sj_xts_seq_chk`` cover those.
* The tweak queue entry's context and unit are not checked against the
  group, and no proof discharges the zero tweak or any property of the
  tweak generator and the key manager.
* ``piece_place`` is not compared with the input place in the proof. It is
  the running byte count of the output stream, and every output piece is
  shown to keep its input's byte count, so it equals the input place.
* The unit-level transfer properties (the ``track_*`` and ``recomb_*``
  assertions and the helpers) stay in the harness. In simulation the
  contract checkers and ``sj_xts_seq_chk`` run in their place.

Stealing unit
-------------

The ``cts`` job proves ``sj_cts`` on its own, with the sequencer's finished
pieces and the ready of the recombined block as free inputs. The unit parks
each held block in the steal record of its context, and a tail of that
context, possibly several chunks of other contexts later, reads it back. Two
cycles after the tail the unit offers the recombined block (the tail's ``b``
bytes, then the held block's last ``16 - b`` bytes) to the sequencer, and it
keeps ``C_m`` (the held block's first ``b`` bytes with the tail's byte count,
context and ``chunk_last``) until the recombined block comes back from the
lane. The job checks the unit against the two contracts it drives, which are
also bound as assertions into both directions of ``sj_top``.

Contracts
~~~~~~~~~

Both checkers keep a shadow copy of every context's parked block, taken from
the ``hold`` pieces on ``seq_cts_*``, so they take the finished pieces as
inputs too. The copy is one checker-side module, ``sj_parked_shadow``, which
each contract instantiates as ``u_parked``. It picks the held block and the
tail out of a cycle's pieces, keeps the parked flag, block and fail bit of
every context, and returns the parked block that belongs to this cycle's
tail. A hold on an earlier lane of the tail's own group belongs to that
tail. A tail whose context has nothing parked, which only a reset leaves
behind, makes a failed pair.

``sj_recomb_contract`` covers ``cts_seq_recomb_*`` and ``cts_seq_credit``
(``sj_cts`` to ``sj_xts_seq``):

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``recomb_after_tail``
     - the offer is valid only after a tail and until its handshake, so each
       tail is offered once
   * - ``recomb_in_time``
     - the offer is valid by the second cycle after its tail
   * - ``recomb_block_joined``
     - the block is the tail's first ``b`` bytes followed by bytes ``b`` to
       15 of its context's parked block, or zero when the pair failed
   * - ``recomb_fail_joined``
     - the fail bit is set exactly when the parked block or the tail failed
       or nothing was parked
   * - ``recomb_held_while_stalled``
     - an offer without ready stays valid and unchanged in the next cycle,
       which the sequencer needs because it copies the offer before raising
       ready
   * - ``credit_after_hold``
     - ``cts_seq_credit`` is high exactly in the cycle after a hold piece,
       so one credit returns per parked block

``sj_cm_contract`` covers ``cts_eg_valid`` and ``cts_eg_piece`` (``sj_cts``
to ``sj_egress``). The two builds differ in timing, as described for the
``C_m`` port.

.. list-table::
   :header-rows: 1

   * - Property
     - Build
     - Meaning
   * - ``cm_failed_is_zero``
     - both
     - a failed ``C_m`` carries zero data
   * - ``cm_after_recomb``
     - small
     - ``cts_eg_valid`` is high exactly in the cycle after a recombined
       piece on lane 0 while a pair is out, so every ``C_m`` leaves once
       and in stealing order
   * - ``cm_while_waiting``, ``cm_beside_recomb``
     - large
     - ``cts_eg_valid`` is high only while a pair is out, and always in the
       cycle of its recombined piece
   * - ``cm_fields``
     - both
     - context, byte count and ``chunk_last`` are those of the pair's tail
   * - ``cm_fail_with_recomb``
     - small
     - the fail bit equals that of the recombined piece before it
   * - ``cm_data``
     - both
     - unless ``C_m`` or (large build) its recombined piece is failed, the
       data is the first ``b`` bytes of the parked block and zero above

In the large build the unit never sets the fail bit of ``C_m`` itself.
Egress adds the recombined piece's flag and zeroes the data, so a ``C_m``
whose tail found nothing parked reaches egress unflagged only if the
sequencer drops the fail bit of a failed offer.

Helpers
~~~~~~~

For the induction the harness ties the unit's flops to the contracts' shadow
state. The parked bits equal the shadow, the shadows of the two contracts
agree, the steal record's write buffer never holds more than one entry, and
the newest record of every parked context (the buffer entry, else the RAM
word) equals its shadow block and fail bit. Each stage of the one pair out
is tied to the pair's age in the recombined-block checker: the read stage,
the offer, the ``C_m`` register and its send flag, with the joined block and
``C_m`` data equal to what the checkers expect. The control tasks leave the helpers out, so that their bugs
must show in a contract property.

Results
~~~~~~~

The whole job took 45 s with two engines at a time on the shared machine.
The times below are each task's elapsed time within that run, so they
include waiting for an engine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``prove``, one lane
     - ``smtbmc yices``, k-induction depth 3
     - pass, unbounded
     - 38 s
   * - ``prove_l2``, two lanes
     - ``smtbmc yices``, k-induction depth 3
     - pass, unbounded
     - 44 s
   * - ``cover``, ``cover_l2``
     - ``smtbmc yices``, depth 24
     - every cover reached, the hard case at step 7 (one lane) and step 6
       (two lanes)
     - 11 s and 13 s
   * - ``control``
     - ``smtbmc yices``, BMC depth 16
     - the expected failure of ``recomb_fail_joined`` at step 5
     - 39 s
   * - ``control_early``
     - ``smtbmc yices``, BMC depth 16
     - the expected failure of ``recomb_fail_joined`` at step 3
     - 38 s

The hard case (``wait_across_chunk``) is a held block of one context that
waits while a piece of another context ends its chunk, then a tail of the
first context that ends a chunk of its own, and ``C_m`` leaving unfailed
with that context after the recombined block's handshake.
``wait_across_pair`` adds a whole stealing pair of another context, with its
``C_m``, while the first block waits. ``failed_pair_out`` reaches a failed
pair leaving, ``credit_back`` the credit of the waiting block, and at two
lanes ``pair_in_one_group`` a held block and its tail in one group.

The ``control`` task drops the held block's fail bit from the pair, and
``control_early`` raises the offer in the cycle the tail is read, before the
pair is joined. Both are sed edits of a copy of ``sj_cts``, checked with
``grep -c``.

A first attempt without helpers, with one byte of every block free, did
not get far. ``abc pdr`` did not finish within 5 minutes, and plain BMC
needed more than a minute for step 11, because the solver has to match
128-bit words that reach the unit and the checkers through different
records. With the helpers every induction step is short, and the data can
stay free.

In simulation both checkers passed, bound in both directions, in these
top-level tests of the small and the large build: ``roundtrip``,
``cts_roundtrip``, ``cts_interleave``, ``cts_errors``, ``cts_reset_held``,
``cts_key_contention``, ``cts_units``, ``cts_tails``, ``cts_stall_release``,
``cts_long_run``, ``interleave`` and ``reset_mid_traffic``, and in the small
build also ``errors``, ``egress_stall``, ``soak_1`` and ``zeroize_traffic``.
The unit testbenches ``cts`` (one lane, 64 contexts) and ``cts_l2`` (two
lanes, 256 contexts) bind both checkers as well and pass with them.

Not covered
~~~~~~~~~~~

The proof runs at ``NumCtx`` 4. The unit indexes its flops and its record by
the low bits of the context, which the harness keeps below ``NumCtx``, so a
larger table widens the same structure. Reset may be asserted in any cycle
after the first. The data of the recombined piece that comes back from the
lane is not checked here, because ``sj_cts`` never reads it, and whether the
sequencer keeps a failed offer failed is its own property. The transfer
property ``failed_pair_fails_cm`` stays in the harness and has no checker in
simulation. Both contract checkers are bound as assertions in both
directions of the top-level builds.

Sequencer and stealing unit together
------------------------------------

The ``seq`` and ``cts`` jobs now rest on each other's contracts instead of
on rules written into each harness. Each job asserts the checkers of the
interfaces its unit drives and assumes, with ``Assume`` set, the checkers of
the interfaces it receives. The same checker modules are bound as
assertions into both directions of ``sj_top``, so a rule that one proof
assumes is checked in the other proof and in every top-level test.

The stealing unit needs two rules about the recombined piece that
``sj_piece_contract`` cannot state, because that checker sees only the
finished pieces and not the recombined-block offer. We wrote them as one
more checker driven by the sequencer, ``sj_recomb_issue_contract``. It is
bound in ``sj_top`` next to the other sequencer contracts.

.. list-table:: ``sj_recomb_issue_contract`` (sequencer to ``sj_cts``)
   :header-rows: 1

   * - Property
     - Meaning
   * - ``recomb_after_handshake``
     - a recombined piece leaves only after the handshake of an offer
       (``cts_seq_recomb_valid`` and ``seq_cts_recomb_ready``), and the
       handshake is used up by that piece
   * - ``one_handshake_per_recomb``
     - no second handshake comes before the recombined piece of the first
       has left, so there is exactly one recombined piece per handshake
   * - ``recomb_fail_kept``
     - a recombined piece is failed when the offer it was taken from was
       failed

The checker exposes ``recomb_taken`` (an offer taken, its piece still to
leave) for a harness. ``recomb_fail_kept`` replaces the assertion of the
same name in the sequencer harness.

Sequencer proof
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Checker
     - Role
   * - lane inputs and outputs ``seq_lane_*``, ``lane_seq_*``
     - ``sj_lane_contract``
     - asserted
   * - finished pieces ``seq_cts_*``
     - ``sj_piece_contract``
     - asserted
   * - recombined pieces against the offer
     - ``sj_recomb_issue_contract``
     - asserted
   * - recombined block ``cts_seq_recomb_*``, held-block credit
       ``cts_seq_credit``
     - ``sj_recomb_contract``
     - assumed
   * - piece groups ``ing_seq_*``
     - ``sj_group_contract``
     - assumed
   * - egress credits ``eg_seq_credit``
     - ``sj_credit_contract``
     - assumed
   * - ``C_m`` on ``cts_eg_*``
     - ``sj_cm_contract``
     - assumed

``sj_recomb_contract`` is used as it is. It takes the finished pieces as
inputs, which the harness has, and it is stronger than the old harness
rules: the offer is the exact join for every context, not only the tracked
one, it must come by the second cycle after its tail, and the credit comes
exactly one cycle after a held block. The job also assumes
``sj_group_contract`` and ``sj_credit_contract``.
``sj_credit_contract`` owes the credit of a tail only once its ``C_m``
reaches egress, so it needs ``cts_eg_valid``. The harness makes
``cts_eg_valid`` and ``cts_eg_piece`` free inputs and assumes
``sj_cm_contract`` on them, which in the one-lane build puts ``C_m``
exactly in the cycle after the recombined piece.

These assumptions of the harness are not part of any contract:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Why it is needed
   * - the tracked piece's number does not wrap (count guard), and the
       tracked context, number and byte are fixed from the start
     - harness construction
   * - reset in the first cycle only
     - harness construction
   * - tweak queue entries and record initialisations carry a zero tweak,
       and a record initialisation names a context below ``NumCtx``
     - no contract of the tweak generator exists
   * - key responses, namespace state and the tweak lane slot are free
     - none needed

An idle group never carries a held block or a tail. The architecture
description states this for an idle chunk, and ``sj_group_contract`` now
has it as ``group_idle_no_pair``, which the ``repack`` job asserts and this
job assumes.

An idle group can come between a held block and its tail, because a chunk
of that context that fails its framing can arrive there. The sequencer
passes the idle group's piece on as a failed piece of its context, so it
leaves between the two, which ``sj_piece_contract`` allows for failed
pieces. The harness leaves this case open, and the proof covers it in both
directions. The cover ``cover_split_pair`` reaches it: a failed piece of an
idle group leaves while its context's held block waits, and the pair's
recombined block then leaves unfailed. The top-level test
``bad_chunk_in_steal`` sends such a chunk in both directions.

With that case open, the helper that follows held blocks and tails along
the pipeline lets a piece stand between a held block and its tail when it
belongs to an idle group (in the skid and in stages 1 and 2, where the group
flag is still there) or is failed (in the lanes and at the output). The
first run then failed induction on that helper. The counterexample starts
with an unfailed idle piece of a context in stage 2 while that context's
held block waits, and the helper fails once the piece enters the lane,
where only the fail bit marks it. Stage 1 fails every idle piece, so the
missing invariant was that an idle piece in stage 2 is failed. We added it
as a helper, together with two that keep a held block or a tail out of an
idle piece in the skid and in stage 1, and the induction closed.

New helper assertions tie the assumed checkers' shadow state to the
harness for the induction: the open offer and the stalled offer, the
held-block credit, the held flags of ``sj_recomb_contract`` and
``sj_group_contract`` against those of ``sj_piece_contract`` and the
harness, the tracked context's parked block, the expected join of the open
offer, ``recomb_taken`` against the sequencer's copied offer and the
recombined piece in the lane, and the ``C_m`` state of ``sj_cm_contract``
against the open pair. The credit helper now counts the pieces outstanding
as the held block credits owed, the egress credits owed by
``sj_credit_contract``, and one for a tail whose ``C_m`` has not reached
egress yet.

Stealing unit proof
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Checker
     - Role
   * - recombined block and held-block credit
     - ``sj_recomb_contract``
     - asserted
   * - ``C_m`` on ``cts_eg_*``
     - ``sj_cm_contract``
     - asserted
   * - finished pieces ``seq_cts_*``
     - ``sj_piece_contract``
     - assumed
   * - recombined pieces against the offer
     - ``sj_recomb_issue_contract``
     - assumed

The harness no longer states any rule about the pieces. The only harness
assumption left is reset in the first cycle. The egress credits
``eg_seq_credit`` are a free input of the harness, so the credit bound of
``sj_piece_contract`` never holds a piece back, and the tracked byte of
that checker is tied off, as in the top-level binds.

The assumed contract differs from the old harness rules in three ways. A
piece of a context at or above ``NumCtx`` can now come, as a failed piece
that is neither a held block, a tail nor a recombined block. The cycle after
a recombined piece is empty at one lane (``recomb_gap``). A tail now always
follows a held block of its context (``tail_after_hold``), so the proof no
longer reaches a tail that finds nothing parked. The sequencer never sends
one, and the unit's failed pair for that case is no longer exercised by any
proof. The harness keeps its own
pair state for the helpers and covers, and new helpers tie it to the shadow
state of both assumed checkers.

Results
~~~~~~~

Both jobs were run whole with their default tasks, two tasks at a time, on
the shared machine while two layout runs were under way, after the idle
group rule moved into the group contract, the parked-block shadow moved into
``sj_parked_shadow`` and the sequencer harness dropped its idle group
assumption. Times are each task's own elapsed time.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``seq`` ``enc_prove``
     - ``smtbmc yices``, k-induction depth 4
     - pass, unbounded
     - 79 s
   * - ``seq`` ``dec_prove``
     - ``smtbmc yices``, k-induction depth 4
     - pass, unbounded
     - 76 s
   * - ``seq`` ``enc_cover``, ``dec_cover``
     - ``smtbmc yices``, depth 20
     - every cover reached: tracked piece at step 7, tail 8, recombined block
       13, and the hard case and ``cover_split_pair`` 14
     - 30 s and 26 s
   * - ``seq`` ``enc_zero_control``
     - ``smtbmc yices``, BMC depth 16
     - expected failure of ``track_value_out`` at step 7
     - 13 s
   * - ``seq`` ``enc_steal_control``
     - ``smtbmc yices``, BMC depth 16
     - expected failure of ``wait_stops_issue`` at step 6
     - 15 s
   * - ``cts`` ``prove``, ``prove_l2``
     - ``smtbmc yices``, k-induction depth 3
     - pass, unbounded, at one and at two lanes
     - 37 s and 53 s
   * - ``cts`` ``cover``
     - ``smtbmc yices``, depth 24
     - every cover reached: ``credit_back`` at step 2, ``failed_pair_out``
       6, ``wait_across_chunk`` 7, ``wait_across_pair`` 13
     - 5 s
   * - ``cts`` ``cover_l2``
     - ``smtbmc yices``, depth 24
     - every cover reached: ``credit_back`` at step 2, ``failed_pair_out``
       and ``pair_in_one_group`` 4, ``wait_across_chunk`` 6,
       ``wait_across_pair`` 10
     - 3 s
   * - ``cts`` ``control``
     - ``smtbmc yices``, BMC depth 16
     - expected failure of ``recomb_fail_joined`` at step 5
     - 4 s
   * - ``cts`` ``control_early``
     - ``smtbmc yices``, BMC depth 16
     - expected failure of ``recomb_fail_joined`` at step 4
     - 1 s

The whole ``seq`` job took 125 s and the whole ``cts`` job 60 s. The
non-default ``enc_plain_control`` task was not run. The ``repack`` job's
``prove`` task, which now asserts ``group_idle_no_pair`` as well, passed at
its depth of 6 in 3 min 13 s.

With the shared shadow in place, these top-level tests of the small build
pass with every contract checker bound: ``roundtrip``, ``cts_roundtrip``,
``interleave``, ``bad_chunk_in_steal`` and ``errors``. The unit
testbenches ``cts`` and ``cts_l2`` pass with both stealing unit contracts
bound. The large build was not run.

Egress proof and its contracts
------------------------------

The ``egress`` job proves ``sj_egress`` at one lane on the short package
(``EgressDepth`` 8, ``EgressHeaderDepth`` 4), with the real merge, egress
buffer with its RAM ring, packer, output skid and header queue. It is an
induction of depth one that we split into small tasks, because the solvers
stall on the whole step in one query (see below). At two lanes the same
port properties are checked by BMC from reset (see Two lanes).

Harness and shadow
~~~~~~~~~~~~~~~~~~

The harness ``formal/egress/sj_egress_fv.sv`` drives free sequencer pieces,
C_m and headers, constrained by the contracts of the units that drive them
(see Assumed contracts), and follows one tracked byte with a nonzero value
while every other byte of every kept piece is zero. Egress never branches on
data, so one marked byte stands for any data. A failed piece carries zeros
by contract, so a failed tracked byte is zero from the input on and the
proof follows its place and its fail bit. A held block or a tail from the
sequencer is dropped by the merge. A recombined block counts as a full
block that never ends its chunk, and C_m is a piece of its own. The pieces
of a stealing chunk may come before its header, and the tracked byte takes
its header when that arrives.

For the induction the harness keeps a shadow of every piece between the input
and the packer's group stage. A shadow entry holds the piece's chunk number,
its offset in the chunk, its place in the whole byte stream, its byte count
and its fail and chunk-end flags. Beats in the output skid are followed by
chunk number and offset from the port's own position. The helper assertions
tie every storage location of the unit to that shadow: each live window
entry, the RAM read in flight and each live RAM row hold the piece of the
shadow slot they stand for, the group register holds the next piece, the
packer's held bytes start at the current beat of the current chunk, the
header queue holds the headers from the packer's chunk on, and each skid
entry holds the beat at its place with its header's sideband. The tracked
byte sits in exactly the location its place says. A piece or group whose
chunk has no header yet is bounded by the byte count that the chunk
contract keeps for a chunk that has had all its pieces, or by the input
offset when the chunk is still coming in, and the packer holds no bytes and
no pending chunk end of such a chunk.

The assumed contracts have shadow state of their own, which is free in the
first state of a step task, so two more groups of helpers tie it to the
harness. The first ties the credits. The sequencer's ``outstanding`` count
in ``sj_piece_contract`` equals the credits egress owes, plus the held block
of the last cycle whose credit the stealing unit returns now, plus one while
a tail waits for its C_m. It also keeps the stealing state of the piece and
C_m contracts in step with each other, and the waiting C_m's byte count
between 1 and 15. The second ties the pointers, the counts of open and
early chunks and the offset of ``sj_eg_chunk_contract`` to the harness's
chunk numbers. The harness reads
its headers from that contract's shadow, whose slots keep a header after its
chunk is in. These helpers read the checkers' registers by hierarchical name,
so a change inside one of those checkers must keep the names or update the
helpers.

We check every helper slot by slot and location by location. Indexing by
"the k-th oldest piece" makes the solver rotate the whole shadow through a
pop, and in that form no solver finished the step in ten minutes.

Tasks
~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Mode
     - What it shows
   * - ``base``
     - BMC from reset, 3 steps
     - every helper and every port property holds after reset. A reset in
       the middle of a run leads to the same state, because every register
       that is not reset is free in the first state.
   * - ``frame_*`` (19 tasks)
     - one step from any state
     - one group of frame helpers (positions, counts, headers, pieces ahead
       of their header, credits, contract state) holds in the next state of
       any state that meets all frame helpers
   * - ``data_*`` (8 tasks)
     - one step from any state
     - one group of data helpers (the tracked byte and the fail bits) holds in
       the next state of any state that meets all helpers, with the frame
       helpers assumed in the next state as well, which the frame tasks prove
   * - ``ports``
     - any single state
     - every port property holds in any state that meets all helpers
   * - ``cover``
     - cover, 18 steps
     - the hard case is reachable
   * - ``control``
     - BMC, 12 steps, expected to fail
     - a copy of ``sj_egress`` that lets the second piece after reset into
       the buffer ahead of the first fails the port properties

Together the base, frame, data and port tasks are an unbounded proof of the
port properties. The step tasks stay out of reset. A step into reset ends in
the reset state that ``base`` starts from.

Port properties
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``byte_in_place``
     - the tracked byte leaves in its own chunk at its own offset, as its
       value or, for a failed piece, as zero
   * - ``failed_byte_flagged``
     - the beat with a failed tracked byte has ``m_tuser_error`` set
   * - ``byte_not_skipped``, ``byte_not_lost``
     - the tracked chunk never passes the tracked byte, and never ends before
       it
   * - ``no_beat_before_pieces``
     - the port never has sent more bytes than the pieces brought in
   * - ``last_on_count``
     - ``m_tlast`` comes on the beat that reaches the header's byte count
   * - ``own_ctx``, ``own_bytes``, ``own_io_end``
     - every beat of the tracked chunk carries its header's context, byte
       count and ``io_end``
   * - ``tail_zero``
     - bytes past the chunk end in a last beat are zero
   * - ``held_while_stalled``
     - a beat held by ``m_tready`` low stays valid and unchanged
   * - ``credits_back_when_drained``
     - once every byte taken in has left, no credit is owed
   * - ``credit_within_lanes``, ``credit_after_piece``
     - from ``sj_credit_contract``, asserted

Credit contract
~~~~~~~~~~~~~~~

``sj_credit_contract`` describes ``eg_seq_credit`` from ``sj_egress`` to
``sj_xts_seq``. It counts the pieces egress keeps, as the merge does: a
sequencer piece unless it is a held block or a tail, and C_m on lane 0 in the
small build, or on the last lane beside a recombined block on lane 0 in the
large build. Its output ``credit_owed`` is the number of those pieces whose
credit has not come back.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``credit_within_lanes``
     - at most ``Lanes`` credits in a cycle
   * - ``credit_after_piece``
     - the credits of a cycle never exceed the pieces kept in earlier cycles
       and not yet credited

The egress proof asserts it. ``rtl/chk/sj_egress_contract_bind.sv`` binds it
into both directions of ``sj_top``. It passed in the small top-level tests
``roundtrip``, ``cts_roundtrip``, ``interleave``, ``cts_interleave``,
``egress_stall``, ``cts_key_contention``, ``errors``, ``cts_errors``,
``short_units`` and ``reset_mid_traffic``, and in the large build's
``roundtrip``, ``cts_roundtrip``, ``interleave``, ``cts_interleave``,
``egress_stall`` and ``cts_key_contention``.

Chunk contract
~~~~~~~~~~~~~~

Egress takes its headers in order and gives every piece it keeps to the
oldest header whose chunk is not complete, so it relies on the pieces coming
chunk by chunk in header order. The pieces of a stealing chunk may come
before its header, which the planner sends late (see Planner).
``sj_eg_chunk_contract`` states this at the egress inputs. It sees the
header port and the pieces egress keeps, counted as the merge counts them (a
recombined block as 16 bytes without ``chunk_last``, C_m as a piece of its
own), and keeps a shadow of the headers taken and of the chunks that had all
their pieces before their header. Its outputs give the number of open
chunks, the number of those early chunks and the offset of the next piece
in the oldest chunk still coming in.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``eg_chunk_own_ctx``
     - a piece whose header was taken in an earlier cycle carries that
       header's context, and a piece without one carries the context of its
       chunk's first piece
   * - ``eg_chunk_on_count``
     - the pieces of a chunk whose header was taken in an earlier cycle add
       up to the header's byte count, with ``chunk_last`` on the piece that
       reaches it and on no other
   * - ``eg_chunk_header_matches``
     - a header taken after pieces of its chunk has their context, and their
       byte count if the chunk has had all its pieces, or more bytes than
       they hold if it has not
   * - ``eg_chunk_depth``, ``eg_chunk_early_depth``
     - no more than ``Depth`` headers (by default twice
       ``EgressHeaderDepth``) are open and fewer than ``Depth`` chunks are
       early at once, so the shadow covers them

No unit proof can assert this contract, because no unit drives both the
headers and the pieces. ``rtl/chk/sj_egress_contract_bind.sv`` binds it into
both directions of ``sj_top``, so every top-level test checks it. In its
present form it passed in the small build's ``roundtrip``,
``chunk_any_byte``, ``new_io_after_carry``, ``short_units``,
``interleave``, ``errors``, ``reset_mid_traffic``, ``random_start``,
``egress_stall``, ``soak_1`` to ``soak_3``, ``zeroize_in_flight``,
``bad_chunk_in_steal`` and every ``cts_*`` test, ``cts_header_stall`` among
them, whose pieces come ahead of their header, and in the large build's
runs of the same tests but ``bad_chunk_in_steal`` and ``soak_3``. We tried to
derive it in the egress proof from the other contracts' places instead, and
it does not follow from them, for three reasons:

- ``sj_piece_contract`` gives every piece its place in its context's stream,
  but puts no rule on ``chunk_last``. It would need ``chunk_last`` on the
  piece that ends at the chunk's last egress byte, a place the planner
  fixes, and so would ``sj_group_contract`` before it.
- ``sj_eg_hdr_contract`` follows the planner's chunks but keeps no place in a
  context's stream. It would need to give each header the place where its
  chunk starts in its context's stream, which it can count from the headers
  themselves.
- Every contract on the path is stated per context. With the two facts above
  the byte count and ``chunk_last`` would follow context by context, but the
  order of the chunks of different contexts, which egress needs because it
  has one header queue, would not. That needs a chunk number across
  contexts that the segment, group and piece contracts all carry, or the
  whole-block order task.

Assumed contracts
~~~~~~~~~~~~~~~~~

The harness assumes the contracts of its neighbours, each instantiated with
``Assume`` 1 on the egress inputs. Inputs that a contract needs but egress
does not see are free inputs of the harness, constrained by nothing but
their own contract.

.. list-table::
   :header-rows: 1

   * - Contract
     - Inputs
     - What egress takes from it
   * - ``sj_piece_contract``
     - ``seq_eg_*``, the unit's ``eg_seq_credit`` and a free
       ``cts_seq_credit``
     - 1 to 16 bytes, zeros in a failed piece, a held block, its tail and
       the recombined block in that order, the empty cycle after a
       recombined block, and the credit bound
   * - ``sj_recomb_contract``
     - the pieces, a free ``cts_seq_credit`` and a free recombined-block
       handshake
     - the stealing unit's credit in the cycle after each held block
       (``credit_after_hold``), which the credit bound counts
   * - ``sj_cm_contract``
     - the pieces and ``cts_eg_*``
     - C_m exactly in the cycle after a recombined block, with its tail's
       context, byte count and ``chunk_last``, zeros when failed
   * - ``sj_eg_hdr_contract``, ``Chunks`` 0
     - ``ctx_eg_hdr*``
     - a header stays until taken and has a nonzero byte count
   * - ``sj_eg_chunk_contract``, ``Depth`` 16
     - the header port, the pieces and ``cts_eg_*``
     - the chunk framing above

The harness writes none of these rules itself. It has one assumption of its
own, that every byte but the tracked one is zero, which is the tracking
technique and not a contract. The bound on the pieces egress holds follows
from the sequencer's ``credit_bound``: a held block counts there until the
stealing unit's credit and a tail until its C_m, and egress counts neither,
so the credits egress owes plus the arriving piece never exceed
``EgressDepth``. A helper shows this relation in every state.

Results
~~~~~~~

All tasks ran with ``smtbmc bitwuzla``, two at a time, as ``formal/run.sh``
runs them, on the shared machine (load average about 4 on 8 cores). The
whole job took 11 min 29 s of wall time. The Yosys runs that prepare the
tasks and the one-lane tasks took the first 5 min 40 s of it, and
``bmc_l2`` most of the rest. Each task has a 1,800-second timeout, which
sby counts from the start of the job. The two-lane tasks are described
under Two lanes.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
   * - ``base``
     - pass, 3 steps from reset
   * - ``frame_*``, 19 tasks
     - pass. ``frame_header`` and ``frame_early`` (the pieces and groups of
       a chunk whose header has not come yet) are the slowest, at 2 min
       40 s and 1 min 49 s, and the others take under 25 s each.
   * - ``data_*``, 8 tasks
     - pass. ``data_ram`` and ``data_window`` are the slowest, at 74 s and
       71 s.
   * - ``ports``
     - pass
   * - ``cover``
     - every cover reached. The hard case (``hard_case_out``) is a tracked
       C_m that went to the RAM because the window was full, leaving in the
       third chunk after chunks of contexts A and B, with the C_m's own
       context A. With the contracts assumed, the C_m needs a held block,
       its tail and the recombined block before it, and the hard case is
       reached at step 14, the RAM path at step 12 and a C_m after
       interleaved chunks at step 9. A tracked byte whose chunk's header
       came after it leaves at step 5 (``late_header_out``).
   * - ``control``
     - fails as expected at step 5 (``failed_byte_flagged``,
       ``last_on_count``)

Before the split we tried ``abc pdr`` on the harness without helpers (no
result after 10 minutes, frame 9) and k-induction with all helpers in one
query (yices, boolector and bitwuzla did not finish the step within 2 to 10
minutes). BMC is no way out here. It reached only 9 to 10 steps in a few
minutes, because the solver has to relate byte sums across every frame.

Two lanes
~~~~~~~~~

With ``-G Lanes=2`` the harness takes a piece on each lane and keeps them
the way the merge does: held blocks and tails are dropped, a recombined
block on lane 0 counts as a full block, and C_m rides on lane 1 beside it,
failed and zeroed when the recombined block failed. Every kept piece gets
its chunk number and offset in lane order, and a free input
(``pick_lane``) chooses the lane of the tracked byte. The port properties
and the assumed contracts are those of one lane. The helpers take one piece
a cycle, so the harness leaves them out at two lanes (``g_helpers``) and
the two-lane tasks are BMC from reset.

The buffer's window holds four pieces per lane. With the short package's
8 pieces at two lanes every piece would fit in the window and the RAM path
would never be used, so the two-lane tasks raise ``EgressDepth`` to 16 in
their copy of the package. The sequencer's credit bound follows it.

The chunk contract lets the pieces of a stealing chunk come before its
header, and with that every case below comes two to four steps earlier
than when each piece followed its header, and each step costs the solver
far more. ``smtbmc bitwuzla`` checks 7 cycles (steps 0 to 6) in 6 min 22 s.
With every port property, step 7 did not finish in 18 minutes, and
``abc bmc3`` stayed in frame 6 for 20 minutes. Split by property,
``tail_zero`` alone passed 9 cycles in 9 min 30 s, the framing and
sideband properties without the four data properties did not finish step
8 in 16 minutes, and ``byte_in_place`` alone did not finish step 7 in 16
minutes. The same harness with every kept piece assumed to come after its
header passes 9 cycles in 4 min 9 s, so the cost lies in the added
behaviour and not in the contract's own logic. The covers show what the
bound reaches:

.. list-table::
   :header-rows: 1

   * - Cover
     - Step
   * - ``pair_byte_out`` (the tracked byte came in a cycle with a kept
       piece on each lane, and leaves unfailed)
     - 4
   * - ``cm_byte_out`` (the tracked byte is in a C_m on lane 1 beside its
       recombined block)
     - 5
   * - ``tracked_byte_out``, ``tracked_failed_out``, ``stalled_beat``
     - 5
   * - ``late_header_out`` (the tracked byte's chunk took its header after
       the byte)
     - 5
   * - ``cm_interleaved_out``
     - 7
   * - ``ram_piece_out``
     - 10
   * - ``hard_case_out``
     - 12

So the 7-cycle bound covers pieces on both lanes, a whole stealing pair
with its C_m and a byte that came before its chunk's header, which is every
case the earlier 9-cycle bound reached, but not a C_m after another
context's chunk (step 7) and not a tracked byte that passes the RAM (step
10). The default ``cover_l2`` runs to step 9 and leaves out the two RAM
covers, which ``cover_ram_l2`` (not a default task) reaches. The control
``control_l2`` puts the pieces of a cycle into the buffer slots in reverse
order, a bug that exists only at several lanes, and fails ``tail_zero`` at
step 4.

.. list-table::
   :header-rows: 1

   * - Task
     - Mode
     - Result
     - Time
   * - ``bmc_l2``
     - BMC, 7 steps
     - pass, bounded at 7 cycles from reset
     - 6 min 22 s
   * - ``cover_l2``
     - cover, 10 steps, RAM covers removed
     - every cover reached, by step 7
     - 7 s
   * - ``cover_ram_l2`` (not a default task)
     - cover, 18 steps
     - every cover reached, the hard case at step 12
     - 2 min 26 s, run alone
   * - ``control_l2``
     - BMC, 12 steps, expected to fail
     - fails as expected at step 4 (``tail_zero``)
     - 3 s

Not covered
~~~~~~~~~~~

At two lanes the proof is bounded at 7 cycles from reset, which reaches
neither the RAM path nor a C_m after another context's chunk, and the
two-lane tasks run with 16 pieces instead of 8. The chunk framing comes from
``sj_eg_chunk_contract``, which no unit proof asserts (see Chunk contract),
and the egress header contract is assumed without its chunk rules. The
depths are those of the short package, and the helpers let pointers wrap at
their width, so they need power-of-two depths (the package's 80 pieces and
16 headers are not proved). The unit-level transfer properties stay in the
harness. In simulation they are checked by ``sj_egress_order_chk`` and
``sj_egress_chk``.

Bounds and sizes
~~~~~~~~~~~~~~~~

The ``egress`` job runs on the short package, like the other unit jobs, and
needs no bound. Its helpers locate every piece in the window, the RAM read in
flight and the RAM ring, and every beat in the output skid, so the RAM path
and the wrap of the RAM ring are inside the proof. The buffer is proved on
its own as well, by ``egress_buf`` at depths 6 to 48. The package depths of
80 pieces and 16 headers are proved by neither job. The ``ingress`` job
needs no bound, because its helper assertions locate every beat in the
64-entry buffer.

Tweak generator
---------------

The ``tweak`` job proves ``sj_tweak_gen`` with its request skids, the two
tweak queues, the first-tweak queue, the block queue and the record skid.
The scope resolver, the key manager's K_T port, the lane that encrypts ``N``
and the alpha jump are cut, and their outputs are free. The generator makes
one tweak per data unit, E_KT(N), for the planner of each direction, and one
first tweak per descriptor, E_KT(N) times alpha^j, for the tweak record. The
multiplication by alpha for every block is done by the sequencer, so the
contract is about the tweak of a unit and of a descriptor, not of a block.

Contract
~~~~~~~~

``sj_tweak_contract`` covers ``twk_seq_tq`` and ``twk_seq_init`` of one
direction (parameter ``Dir``), together with the generator's side of the
scope, K_T read, lane and jump ports. It follows every request from its
grant through the fixed pipeline. The scope request leaves one cycle after
the grant, or three with ``TweakSlot`` set, where the job first waits
``TweakSlotDelay`` cycles for the write port's bubble, and it is answered
``ScopeLatency`` cycles later, K_T is read in the
next cycle, the lane input follows two cycles after the answer, and the lane
output comes ``LaneLatency`` cycles after that. From the request, the
answer, the key response and the lane output the checker predicts the queue
entry or the record. The three requesters
share one pipeline, and a request may wait in its skid while another is
granted, so the order of grants cannot be seen at the ports. The checker
therefore takes the generator's ``grant`` as an input, the only internal
signal it reads. A request of the other direction only matters to it where
the two share the scope, key and lane ports.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``one_grant``, ``unit_grant_has_request``,
       ``first_grant_has_request``
     - at most one grant a cycle, and each grant takes a request that is
       waiting or arrives in that cycle
   * - ``unit_outstanding_bound``, ``first_outstanding_bound``
     - no more requests of the direction are outstanding than the skid and
       the reserved entries hold (``TweakQueueDepth`` + 1 unit requests,
       ``FirstTweakDepth`` + 1 first tweaks)
   * - ``scope_request_in_step``, ``scope_request_of_job``,
       ``scope_request_needs_job``
     - a scope request leaves exactly one cycle (three with ``TweakSlot``)
       after the grant of a request that did not arrive failed, with its namespace, epoch and
       unit, and never without a grant
   * - ``key_read_after_answer``, ``key_read_slot``
     - K_T is read in the cycle after every answer that did not fail, from
       the answer's slot
   * - ``lane_in_step``, ``lane_needs_job``, ``lane_block_is_unit``,
       ``lane_key_is_read_key``
     - the lane input is valid exactly for a request that has not failed by
       its key stage, with block ``{0, N}``, the key word and key size of
       the response, and never without a grant
   * - ``unit_tweak_has_result``, ``unit_tweak_of_request``
     - the queue entries leave in the order of the direction's planner
       requests, each once, with the request's context and unit, and only
       after its lane result is known
   * - ``unit_tweak_value``
     - the tweak is the lane output for that request, or zero when the
       entry failed
   * - ``unit_tweak_key``, ``unit_tweak_fail``
     - slot, generation and key size are those of the answer and the key
       response, and the fail bit and code follow the request's own fail
       bit, then the answer, then the slot check (code 13 for an invalid or
       closing slot)
   * - ``jump_has_first_tweak``, ``jump_of_first_tweak``,
       ``jump_product_has_request``
     - a jump request whose tag names the direction belongs to the
       direction's oldest first tweak that has not failed and starts above
       block 0, and carries that tweak's lane output, ``j`` and its tag. A
       product comes back only for a request that was sent.
   * - ``record_to_one_direction``, ``record_has_first_tweak``,
       ``record_of_request``, ``record_value``
     - the records of the direction are written in the order of its intake
       requests, each once, with the request's context, namespace and epoch.
       The tweak is the jump's product for a start above block 0, the lane
       output otherwise and zero when the first tweak failed.

Harness
~~~~~~~

The harness (``formal/tweak/sj_tweak_gen_fv.sv``) builds the generator as
in the small build, with ``TweakSlot`` set, and asserts the contract for
both directions. It also asserts that every request that goes to the
resolver asked for a write port bubble ``TweakSlotDelay`` cycles before
(``bubble_before_scope``), and that every lane input comes
``IngressIssueCycles`` + 1 cycles after a bubble request
(``bubble_before_lane``), which is ``IngressIssueCycles`` after the port
closed. Its input rules are not contracts of any other unit, and
are the job's gaps:

- a requester holds its request until it is taken, the planner ports carry
  unit requests of their own direction and the intake port first tweaks
- the resolver answers exactly ``ScopeLatency`` cycles after each request,
  with any slot, fail bit and code
- the key response is free in every cycle
- the lane's tweak output is valid exactly ``LaneLatency`` cycles after its
  input, with any value
- the jump takes one request at a time, while idle, and returns its tag
  with any product after any delay, as the ``jump`` job proves of
  ``sj_tweak_jump``

Every value that the generator only moves is narrowed to a few low bits:
context, namespace, epoch, unit, starting block, slot and generation to two
bits, the key word, the lane output and the product to eight. The generator
never branches on these values, except for the test of ``j`` against 0,
which both widths reach, so a value sent to the wrong place shows in the low
bits as well.

For the induction the harness ties every place where a request can wait to
the contract's rings: the request skids, the reservation counters, the
pointers and occupancy of the three queues, every tweak queue entry, every
first-tweak and block queue entry, both entries of the record skid and the
request in the jump. The pipeline between grant and queue needs no helpers,
because the induction is deeper than the pipeline.

Results
~~~~~~~

The three tasks ran apart, each with two engines at a time on the shared
machine, and the times below are each task's elapsed time.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``prove``
     - ``smtbmc bitwuzla``, k-induction depth 14
     - pass, unbounded
     - 3 min 17 s
   * - ``cover``
     - ``smtbmc yices``, depth 20
     - every cover reached, the hard case at step 18
     - 23 s
   * - ``control``
     - ``abc bmc3``, BMC depth 20
     - the expected failure of ``record_value`` at step 18
     - 22 s

The hard case (``next_unit_after_other``) is a unit tweak of the write
direction for unit ``N + 1`` of a context, after that context's tweak for
``N`` and a tweak of another context, in a run where a jumped first tweak
has already been written. ``jumped_read_record`` reaches a jumped first
tweak written into the read direction's record at step 17.

The control task writes a jumped first tweak with the tweak it had before
the jump, by a sed edit of a copy of ``sj_tweak_gen`` that is checked with
``grep -c``. Cover and control run without the helpers, so the control's
bug shows in a contract property.

With the two cycles of wait for the write port's bubble the pipeline from
grant to queue became as long as an induction of depth 12, which then failed
on the first-tweak ring helpers, so the depth went to 14. Two earlier
attempts did not finish. ``abc pdr`` without helpers had proved
13 of its properties when it stopped at the 5-minute timeout, and k-induction at
depth 12 with ``smtbmc yices`` did not decide its last step within 5
minutes. The same induction with ``bitwuzla`` finishes. Before the values
were narrowed, BMC with ``yices`` needed several minutes for step 11, and
after it a few seconds.

In simulation both contract instances passed in the top-level tests
``roundtrip``, ``cts_roundtrip``, ``random_start``, ``alpha_jump`` and
``interleave`` of the small and the large build.

Not covered
~~~~~~~~~~~

The tweak of a unit is proved to be the lane's output for that unit's
block ``{0, N}`` and K_T, and the first tweak to be the jump's product. That
the lane computes AES and that the jump multiplies by alpha^j is left to the
top-level tests, which compare every ciphertext with OpenSSL, and to the
unit tests of the lane and the jump. The contract does not state
setup done or the error report, which ``sj_tweak_gen_chk`` checks in
simulation. The proof runs at ``NumCtx`` 4 on the short package and with
the narrowed values above. No job assumes the contract yet, since the
sequencer proof still takes every tweak as zero.

In simulation the contract is bound as an assertion in both directions of
``sj_top``.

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
about 10 more. The order runs were made before intake registered the
namespace entry, which takes every descriptor one cycle longer, and were not
run again.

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
model. The unit jobs and their contracts (see Composition) take the proof
apart at the interfaces instead, and neither order task is a default task.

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
