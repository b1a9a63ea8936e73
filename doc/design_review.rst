Design review
=============

The plan was checked before any RTL by working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets. A second review of the plan added DR12 to
DR16, and DR17 and DR18 are faults in the plan found while the units were
built. DR19, DR20, DR22 and DR24 were found when ``sj_ctx`` was laid out
alone, DR23 when the encrypt sequencer was, DR25 by the latency tests of
unit sizes with a tail, DR26 by a latency measurement of a write stream
during a tweak encryption, and DR27 to DR31 in a review of those two
fixes. The
abort cases DR14 and DR15 no longer apply because abort was dropped from
the block, which the requirements never asked for. Each row gives the failing
case, its severity, the fix now in the design and the test or run that
covers it. Top-level tests are named ``top-<build>-<test>`` and unit tests
``unit-<name>``, as ``make test`` prints them. A row whose test does not
exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A 4 KiB chunk of 16-byte units that is not the I/O's first chunk. If
       the planner reserved every unit's tweak before passing the chunk
       down, a queue shallower than 256 entries would stop the direction.
     - hang
     - The planner sends one segment per unit and reserves a tweak-queue
       entry per segment. The sequencer waits at a unit start whose tweak
       is not back.
     - ``top-small-short_units``, ``unit-ctx`` (16- and 32-byte units with
       the tweak ready mostly low)
   * - DR2
     - Chunks X (512 bytes, mid-unit), Y (32 bytes), X again. The second
       X's record read is issued before the first X's write lands, and a
       bypass for adjacent chunks finds no match, so tweaks are reused.
     - data corruption
     - Every record has a write buffer (``sj_rec_wbuf``) that every read is
       matched against, youngest match first.
     - ``top-small-interleave``, ``unit-rec_wbuf``, ``unit-ingress``
       (X, Y, X and X, Y, Z, X with 1-byte middle chunks)
   * - DR3
     - A descriptor for context 5 at cycle 0 and its first beat at cycle 1.
       The planner reads the plan record before intake's write lands.
     - data corruption, hang
     - A setup-pending bit per context, set at accept and cleared when the
       first tweak is written, holds the planner's header.
     - ``top-small-first_beat_after_desc``, ``top-large-first_beat_after_desc``,
       ``unit-ctx``
   * - DR4
     - Reset, or an I/O that ended abnormally, leaves 7 open bytes in a
       carry record. The next I/O on the context shifts every block by 7.
     - data corruption
     - The open-byte count comes from the plan record only, never from the
       carry record.
     - ``top-small-new_io_after_carry``, ``top-small-random_start``
   * - DR5
     - A 528-byte chunk in a 4 KiB unit, large build. The last cycle issues
       one block but the tweak advances by alpha squared.
     - data corruption
     - The running tweak advances by alpha once per piece issued.
     - ``unit-seq_enc`` and ``unit-seq_dec`` (odd piece counts, both lane
       counts), ``top-large-chunk_any_byte``, ``top-large-roundtrip``
   * - DR6
     - 4 KiB units and chunks of 8, 4096 and 4088 bytes for X, with a chunk
       of Y between the last two. X's next-unit tweak queued with the
       4096-byte chunk is popped by Y's chunk.
     - data corruption, cross-context key use
     - A unit starts in the chunk that emits its first piece, and every
       queue entry carries its context and ``N``, which an assertion in
       ``sj_xts_seq_chk`` checks at every pop.
     - ``top-small-interleave``, ``unit-ctx``
   * - DR7
     - Namespace 2 is disabled, rewritten with another base and committed
       between two units of a running I/O. The remaining units use the new
       keys with no error.
     - data corruption
     - Each commit changes the namespace's epoch, the descriptor copies it,
       and a unit whose epoch differs fails.
     - ``top-small-recommit_in_flight``, ``unit-scope``
   * - DR8
     - Rotation with m = 3 near N = 2^64 - 1 cannot be committed under the
       2^44 limit when the scope covers N from 0.
     - required case impossible
     - Each namespace has a first N as well as a last N, the limit check
       uses the range between them, and an I/O that would step past
       2^64 - 1 fails instead of wrapping.
     - ``top-small-scopes``, ``unit-scope``, ``unit-ctx`` (wrap)
   * - DR9
     - An idle engine and a 512-byte chunk whose tweak is ready. The header
       appears only with the first beat and the planner adds 2 to 3
       cycles, giving 41 to 43.
     - target missed
     - The planner takes the header from the port when the queue is empty,
       its record read overlaps the buffer write, and both buffers are
       bypassed when empty.
     - ``top-small-latency``, ``top-large-latency``
   * - DR10
     - Two descriptors with mid-unit starts one cycle apart. The second
       first tweak leaves the non-stalling tweak pipe while the jump
       multiplier is busy.
     - hang
     - Intake reserves a first-tweak queue entry before it accepts a
       descriptor, and descriptor writes go through the record write
       buffers.
     - ``unit-tweak`` (bursts of first tweaks), ``top-small-alpha_jump``
   * - DR11
     - A long run of 520-byte units. The held block, the tail and the
       recombined block each take an egress credit but only two pieces
       reach egress.
     - hang
     - A parked block returns its credit at once and the recombined block
       takes a fresh one.
     - ``unit-seq_enc``, ``unit-seq_dec``, ``unit-cts``, ``unit-cts_l2``, and
       the assertion ``credits_home_when_empty`` of ``sj_credit_chk`` in every
       top-level test, ``top-*-cts_long_run`` (300 units of 520 bytes a
       direction against a slow egress) and ``top-large-cts_interleave``
       (all 256 contexts waiting for a tail at once)
   * - DR12
     - Chunks X1, Y (one block) and X2 with no bubble. X2's tweak record is
       read before X1's final tweak is written, and matching only at read
       time misses it.
     - data corruption
     - A read result held before use keeps comparing itself with later
       writes to its context and takes the newest value.
     - ``unit-rec_wbuf`` (held read), ``top-small-interleave``
   * - DR13
     - A descriptor for namespace 3 is accepted, then namespace 3 is
       disabled and committed again with another base slot before the
       data arrives. The first unit keeps the tweak and slot made at
       accept.
     - data corruption
     - Every unit, the I/O's first included, is checked against the
       namespace's enable and epoch when its first piece issues.
     - ``top-small-recommit_in_flight`` (descriptor posted, no data yet)
   * - DR14
     - Context X is aborted while its first tweak waits for a long jump,
       freed, and posted again. The old result starts the new I/O.
     - data corruption
     - none
     - not applicable: the block has no abort. An I/O the host cannot
       finish is ended by sending its remaining bytes or by a reset, so a
       context is never freed with a first tweak outstanding
   * - DR15
     - X is aborted while an accepted chunk of X waits in the header queue
       behind a held chunk. X is freed and posted again, and the old chunk
       is taken as the new I/O's data.
     - data corruption
     - none
     - not applicable: the block has no abort, so a context is freed only
       by its own I/O-end beat, which leaves after every chunk of the I/O,
       or by a reset
   * - DR16
     - A 100-byte write in a namespace of 4096-byte units. The end falls
       inside a block, and the plan left the outcome open.
     - data corruption or hang
     - An I/O may end only on a block boundary or at the unit end. Any
       other length is accepted as a failed I/O that emits its bytes as
       zeros.
     - ``top-small-errors``, ``unit-ctx``
   * - DR17
     - The plan gives each slot RAM one reader but leaves the port type
       open, and the platform's large macros are one-port. A load writing
       slot 5 takes the port in the cycle a lane reads slot 3, and the lane
       gets the previous read word with slot 3's valid state.
     - data corruption
     - The slot RAMs are 1R1W, so the key manager's writes never take a
       reader's cycle.
     - ``unit-keymgr`` (every slot read every cycle during loads)
   * - DR18
     - The plan fails an I/O "from that chunk on" when ``tlast`` disagrees
       with the byte count. The disagreement is seen only at the chunk's end,
       after earlier blocks of a 4 KiB chunk have left egress.
     - requirement impossible
     - The I/O fails from the first piece holding a byte of the offending
       beat, and the specification says so.
     - ``top-small-errors``, ``unit-ingress``
   * - DR19
     - ``sj_ctx`` laid out alone under the half-cycle port budgets. The
       planner let a chunk's first segment leave in the cycle its egress
       header was taken, so ``eg_ctx_hdr_ready`` reached
       ``ctx_ing_seg_valid`` through logic (-173 ps before placement), and
       the unit tweak request left 882 ps after a flop (-13 ps). Waiting a
       cycle for the header instead costs the latency a cycle (41 against
       40).
     - timing
     - ``sj_ctx`` offers the segment from flops with a flag for a segment
       that still waits for its header, and one gate in ``sj_top`` lets it
       through in the cycle the header is taken. The tweak request leaves
       through a skid buffer, its segment waits for the request's
       handshake, and the segment queue has a third entry so the wait costs
       no rate.
     - ``make elab`` (no input to output path at the ports of ``sj_top``),
       ``make pnr`` (``sj_ctx``, large build, met setup after global routing,
       detailed route not finished), ``unit-ctx``,
       ``top-small-latency``, ``top-large-latency``
   * - DR20
     - ``sj_ctx`` after clock tree synthesis. ``ctx_ing_hdr_ready`` came
       from the planner's read stage through the 256-way context lookup
       behind ``read_go``, about 14 levels, and also carried the launch
       clock's insertion delay of about 400 ps (-358.6 ps). The segment
       offer and its header flag were at 0 ps behind the segment queue's
       read multiplexer.
     - timing
     - The planner takes headers through a one-entry skid
       (``sj_ready_skid``) whose empty flag is the ready. A header passes
       through an empty skid in the cycle it arrives, so the latency stays
       at 40 cycles. The segment queue keeps its head in entry 0
       (``sj_head_fifo``), so the segment port leaves flops.
     - ``make pnr`` (``sj_ctx``, large build, meets setup after global
       routing, detailed route not finished), ``unit-ctx``, ``top-small-latency``,
       ``top-large-latency``, ``top-small-throughput_small``,
       ``top-large-throughput_large_512``
   * - DR21
     - Every unit laid out alone under the half-cycle port budgets. Once the
       AES lanes and the alpha jump moved into ``sj_top``, six units had a
       path from an input port to an output port through logic alone, which
       those budgets give no time: the namespace and slot readback
       multiplexers of ``sj_scope`` and ``sj_keymgr``, the stealing unit's
       bypass of ordinary pieces to the egress and its held-block credit,
       the tweak generator's forwarding of jump results and readies, and
       the sequencer's ingress join, key read and lane input multiplexer.
       ``make elab`` checked only the ports of ``sj_top``.
     - timing
     - Each path now passes a flop inside one of the two units it joins,
       with no cycle on a block's path: registered lookups in the scope
       resolver and key manager, the egress merging the sequencer's pieces
       with ``C_m`` itself, ready skids and registered results in the
       tweak generator and the sequencer, and the key word and the tweak
       slot's multiplexer moved beside the lanes in ``sj_top``
       (``sj_lane_feed``). ``make unit-paths`` checks every layout entry
       in ``make ci``.
     - ``make unit-paths`` (21 of 21 entries), ``unit-scope``, ``unit-ctx``,
       ``unit-keymgr``, ``unit-cts``, ``unit-egress``, ``unit-tweak``,
       ``unit-seq_enc``, ``unit-seq_dec``, ``top-small-latency``,
       ``top-large-latency``, ``top-small-select_readback``,
       ``top-small-desc_meets_command``, ``top-small-tweak_rate``,
       ``top-small-cts_stall_release``, ``make pnr`` (``sj_scope``,
       ``sj_cts``, ``sj_egress``, ``sj_tweak_gen``, ``sj_keymgr`` and both
       sequencer directions pass)
   * - DR22
     - The large ``sj_ctx`` after global routing. The chunk header's
       context passed the planner's header skid in the cycle it arrived,
       behind the hold buffers its input needs, into the record write
       buffer's index compare and its fanout-48 select of the matching
       entry (-5.6 ps at WC). Registering the header first would cost the
       latency a cycle (41 against 40).
     - timing
     - The planner's record buffer (``sj_rec_wbuf`` with
       ``LateHitSelect``) registers only which slot holds the youngest
       match and picks that entry from its new slot in the next cycle, when
       the read result is due anyway. The other users keep the select in
       the read cycle.
     - ``unit-rec_wbuf_late``, ``unit-rec_wbuf``, ``unit-ctx``, formal job
       ``rec_wbuf`` (``late2``, ``late3``), ``make equiv`` (the default
       select unchanged), ``top-small-latency``, ``top-large-latency``,
       ``make pnr`` (``sj_ctx``, large build: the header paths keep
       hundreds of picoseconds after global routing, the unit ends at
       +0.02 ps on another path in intake and has no detailed route)
   * - DR23
     - The small encrypt sequencer after routing (-15.7 ps at WC). The
       first stage loaded only on an accept, and the accept depends on the
       group and its pieces in their arrival cycle (tweak pop, piece count
       against the credits). The group input passed nine hold buffers
       before that enable, which fans out to every bit of the stage.
     - timing
     - The stage's fields load whenever the stage is free or moves on, and
       only its valid bit takes the accept. A group that is not accepted
       leaves the stage invalid, so its copy is never used. Cycle counts
       do not change.
     - ``unit-seq_enc``, ``unit-seq_dec``, formal job ``seq``,
       ``top-small-latency``, ``top-large-latency``,
       ``top-small-throughput_small``, ``top-large-throughput_large_4k``,
       ``top-large-throughput_large_512``, ``make pnr``
       (``sj_xts_seq:enc@small`` and ``sj_xts_seq:dec@small`` pass)
   * - DR24
     - The large ``sj_ctx`` after global routing (+0.02 ps). Intake
       compared the namespace entry in the cycle it arrived from the
       resolver's register, so a 16-stage carry chain started at the input
       behind its hold buffers.
     - timing
     - Intake registers the entry's fields in a state of their own before
       any compare, at the same cycle as before, so every command that
       meets a descriptor keeps its outcome. A descriptor takes one cycle
       more (``desc_ready`` five cycles after ``desc_valid`` at the
       earliest, 39 for a unit size that is not a multiple of 16). The
       routed large unit then missed setup on ``desc_valid`` into the
       descriptor copy's enable, so intake now copies the port in every
       idle cycle.
     - ``unit-ctx`` (the racing free and the five and 39 cycle minimum),
       formal job ``intake``, ``top-small-first_cycle_after_reset``,
       ``top-small-desc_meets_command``, ``top-small-recommit_in_flight``,
       ``make pnr`` (``sj_ctx@small`` and ``sj_ctx@large`` pass)
   * - DR25
     - A chunk of an I/O whose unit size is not a multiple of 16, for
       example a 448-byte chunk after a 32-byte one in 520-byte units. The
       planner held the chunk's first segment until ``sj_planner_count`` had
       worked out its egress count, two cycles, or three plus one per set
       bit of the quotient when the chunk ran into the next unit, so every
       block of the chunk left 42 to 45 cycles after its last ingress beat.
     - target missed
     - The first segment is queued at once and the count runs beside the
       later segments. The header follows as a late header, on the port
       within 10 cycles unless an earlier one waits there, and the cut
       stage loads no other chunk before it is queued. Pieces that reach
       egress first wait in its buffer, and the packer starts their chunk
       once the header is in.
     - ``top-small-latency_units``, ``top-large-latency_units``, ``unit-ctx`` (the 10-cycle bound),
       ``top-small-cts_header_stall``, ``top-large-cts_header_stall``,
       ``unit-egress`` and ``unit-egress_l2`` (pieces ahead of their
       header), formal jobs ``planner`` and ``egress``
   * - DR26
     - Small build, slot 0 under a rotation of 4096-byte units, a write I/O
       32 bytes and a read I/O 4032 bytes into their first unit. A 448-byte
       write chunk and a 2048-byte read chunk start together, so the read
       I/O's next unit gets its tweak while the write blocks stream. The
       tweak encryption took lane 0 ahead of the sequencer, which held the
       group it had planned, and every write block from the sixth on left
       41 cycles after its last ingress beat. A write chunk that runs into
       its own next unit lost the cycle the same way.
     - target missed
     - The generator asks the write port for a one-cycle bubble in the
       cycle after the grant, and the job waits two cycles ahead of the
       resolver, so the encryption enters lane 0 exactly 8 cycles after
       the bubble, the path of a block that just meets 40 cycles. The
       sequencer sees the same request and plans no issue into that slot,
       so a group running ahead of the target waits one cycle there instead
       of losing two to a second key read. Tweaks reach their queue 39
       cycles after the grant instead of 37, and each tweak encryption now
       costs the write port a beat instead of the write lane a cycle.
     - ``top-small-latency_shared``, ``unit-tweak`` (bubble and lane issue
       of every job), ``unit-ingress`` (port closed after every request),
       ``unit-seq_enc`` (slot after a bubble), formal jobs ``tweak``,
       ``ingress`` and ``seq``, ``top-small-throughput_small``
   * - DR27
     - A chunk sent right behind a short chunk of a unit with a tail on the
       same port, for example 16 bytes inside a 520-byte unit and then 64
       bytes of another context in 4096-byte units, both tweaks ready. The
       cut stage loads no chunk while the short chunk's egress count runs,
       so the second chunk's first segment leaves a cycle late and its
       blocks leave 41 cycles after their last ingress beat.
     - target missed
     - A stealing chunk that ends inside its unit gets its count in the
       cycle it is cut and queues its header with its first segment, so the
       cut stage is free at once. Only a chunk that runs past its unit's end
       keeps the late header, and the chunk behind it follows that unit's
       stealing pair, which exempts it from the 40 cycles.
     - ``top-small-latency_after_short``,
       ``top-large-latency_after_short``, ``unit-ctx``, formal job
       ``planner``
   * - DR28
     - Small build. A write chunk ends its beats early (``tuser_bytes`` 48,
       ``tlast`` on the first beat), so the port inserts zero beats with
       ``tready`` low. A bubble requested for a tweak encryption in that
       time would fall on a cycle that already has ``tready`` low, yet a
       fill beat enters behind it, and the encryption's lane slot would
       meet that beat's piece. The next chunk's blocks would leave 41 or 42
       cycles after their last ingress beat.
     - target missed
     - A bubble holds the zero fill for one cycle as well as ``tready``.
       It never waits for the fill to end, because a full chunk buffer can
       hold a fill until this very tweak has let the buffer drain.
     - ``unit-ingress`` (port closed after every request), formal job
       ``ingress`` (cover of a fill held by a bubble)
   * - DR29
     - An overrun of a stealing I/O whose last chunk left a held block. Its
       first segment is the tail, and once it is pushed the cut stage's
       record no longer shows the open bytes or the held block. A header
       built after that push would give ``c`` bytes instead of
       ``open + c + 16``.
     - data corruption (egress byte count)
     - Only a stealing chunk in cut mode that runs past its unit's end
       takes a late header. Ended,
       overrun, failed, idle and bad chunks queue their header with their
       first segment as before.
     - formal job ``planner`` (egress header contract), ``top-*-cts_errors``
   * - DR30
     - A stealing chunk whose egress count is zero, for example 16 bytes
       that only complete the held block of a 520-byte unit. A late header
       of 0 bytes would give every later chunk of the direction its
       predecessor's sideband, and a cut stage that waits for a header that
       never comes would hang.
     - data corruption or hang
     - A header is queued only when its count is nonzero, and the count
       frees the cut stage either way.
     - ``eg_hdr_nonzero`` of the egress header contract (formal job
       ``planner`` and every top-level test), ``top-*-cts_units``
   * - DR31
     - The planner's header credit. ``sj_top`` lets a waiting first segment
       through on any header that egress takes, so a late header taken
       ahead of the next chunk's own header would let that chunk's segment
       leave early and push the credit out of range.
     - minor (broken contract)
     - Each egress header queue entry carries a late bit. Late headers do
       not count as credit, and a waiting first segment is not offered
       while a late header is at the head of the queue.
     - ``header_credit_bounded`` in every top-level test,
       ``top-*-cts_header_stall``
