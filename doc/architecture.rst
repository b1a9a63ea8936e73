Microarchitecture
=================

Storsjon-ICE encrypts host writes and decrypts host reads with XTS-AES-128 or
XTS-AES-256 while the data streams between the host DMA and the controller's
data buffer. Each direction is an in-order pipeline of its own: ingress, the
repacker, the XTS lane sequencer with its cipher lanes, and egress. The two
directions share the context table and its planners, the scope resolver, the
tweak generator and the key manager. Data moves strictly in order, one chunk
after another, and the only state that survives a chunk is kept in
per-context records.

Both builds come from the same RTL through the parameters of ``sj_top``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``Lanes``
     - Beat width
     - ``NumSlots``
     - ``NumCtx``
     - ``NumNs``
   * - large
     - 2
     - 256 bits
     - 256
     - 256
     - 32
   * - small
     - 1
     - 128 bits
     - 32
     - 64
     - 8

Identifiers keep the large build's widths in both builds (8-bit context and
slot, 5-bit namespace), so the structs in ``sj_pkg`` do not depend on the
build. A value at or above the build's count is rejected where it enters.

Byte order
----------

Every 128-bit block, key and tweak in the design carries byte ``i`` in bits
``[8i+7:8i]``. Byte ``i`` of a block is the ``i``-th byte of the data stream,
which is also byte ``i`` of the AES input in FIPS 197. The tweak is the
little-endian integer of IEEE 1619, so multiplication by alpha is a left
shift of the whole 128-bit word with ``0x87`` folded into bits ``[7:0]``
(``sj_pkg::xts_double``). The plaintext of a tweak encryption is the 64-bit
data unit number ``N`` in bits ``[63:0]`` and zeros above. An AES-128 key uses
bits ``[127:0]`` of the 256-bit key bus.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - ingress
     - ``sj_ingress``
     - AXI4-Stream slave and framing checks, 64-beat chunk buffer, 4-entry
       header queue, repacker and carry record
   * - context table
     - ``sj_ctx``
     - descriptor intake and checks, busy and setup-pending bits, plan
       records and one planner per direction
   * - scope resolver
     - ``sj_scope``
     - committed namespace table, commit checks, per-unit slot resolution
   * - tweak generator
     - ``sj_tweak_gen``
     - E_KT(N) for every unit, tweak queues, first tweaks into the tweak
       record
   * - alpha jump
     - ``sj_tweak_jump``
     - first tweak times alpha^j for a start at block ``j``, placed in
       ``sj_top`` beside the tweak generator
   * - XTS lane sequencer
     - ``sj_xts_seq``
     - tweak per piece, key read, pre- and post-XOR, egress credits, tweak
       record, issue into the cipher lanes of its direction
   * - AES lanes
     - ``sj_aes_lane``
     - forward or inverse cipher, chosen by ``Decrypt``, 28 stages, key per
       block, placed in
       ``sj_top`` beside the sequencer of their direction, and in the large
       build one more encrypt lane for the tweak generator
   * - ciphertext stealing
     - ``sj_cts``
     - steal record, the held block of each context, recombined blocks sent
       back to the sequencer, ``C_m`` held for egress
   * - egress
     - ``sj_egress``
     - merge of finished pieces with ``C_m``, egress buffer, packing of
       pieces into beats, sideband, skid buffer
   * - key manager
     - ``sj_keymgr``
     - slot RAMs and state, RFC 3394 unwrap, load and zeroize
   * - registers
     - ``sj_regs``
     - APB4 register file, staging registers, error status, interrupt

Internal interfaces
-------------------

Every interface below is a valid/ready handshake unless it says otherwise.
Port names follow ``source_destination_meaning``, so ``ctx_ing_seg`` runs from
``sj_ctx`` to ``sj_ingress``.

Chunk header (``ing_ctx_hdr``)
   Ingress sends one ``chunk_hdr_t`` per ingress chunk to the planner of its
   direction, in chunk order. When the header queue is empty the header is
   taken from the first beat's sideband one cycle after the beat is accepted.
   ``bad`` marks a byte count outside 1 to 4096, in which case ``bytes`` holds
   the beat width in bytes and the chunk is exactly one beat.

   The planner takes headers through a one-entry skid (``sj_ready_skid``),
   and ``ctx_ing_hdr_ready`` is high while the skid is empty, so it comes
   from a flop. A header passes straight through an empty skid. One that the
   planner's read stage cannot take in its cycle waits there, and the ready
   stays low from the next cycle until the read stage takes it.

Plan segment (``ctx_ing_seg``)
   The planner cuts each chunk into segments, one per data unit touched, and
   sends them in order. A segment consumes ``seg_bytes`` bytes of the chunk and
   emits ``(open_bytes + seg_bytes) / 16`` full pieces. With ``flush`` it also
   emits the remainder as one short piece; without it the remainder is written
   to the carry record at ``chunk_last``. ``open_bytes`` is nonzero only on a
   ``chunk_first`` segment and always comes from the plan record, never from
   the carry record. Every segment emits at least one piece, except a chunk
   whose single segment only adds to the carry and such a carry-only last
   segment. The ``seg_bytes`` of a chunk's
   segments add up to its ``bytes``. Bytes of the next unit that do not
   complete a block before the chunk ends are folded into the previous
   segment, because a unit starts in the chunk that emits its first piece. A
   segment that ends with a tail cannot take them, because they do not follow
   the tail on the 16-byte grid, so they form a carry-only last segment of
   their own.

   ``sj_ctx`` offers a segment (``ctx_ing_seg_offer``) and flags a chunk's
   first segment whose egress header has not left yet
   (``ctx_ing_seg_hdr_wait``). Both come from flops, as does
   ``ctx_ing_seg`` itself, because the head of the planner's segment queue
   always sits in entry 0. ``sj_top`` turns the offer into
   ``ctx_ing_seg_valid`` when no header is awaited or in the cycle the
   header is taken, so the segment never leaves ahead of its header and no
   unit has a path from an input port to an output port. A segment that
   waits is not offered while the header on the port is the late header of
   an earlier chunk (see Egress chunk header).

Stealing flags of a segment
   ``hold`` marks a segment whose last full piece is the held block of a
   unit with a tail, and ``tail`` a segment whose ``flush`` piece is that
   unit's tail. A unit's tail ends its segment, so the planner sets
   ``flush`` at the end of every unit with a tail, not only at the I/O end.
   ``out_last`` marks the segment that holds the chunk's last piece that
   reaches egress, which is the last piece of the chunk unless the chunk
   ends with a held block. When the chunk's last segment is nothing but a
   held block (units of 17 to 31 bytes), ``out_last`` goes on the segment
   before it, and a chunk whose egress byte count is zero has no
   ``out_last``. ``last_piece`` marks the segment with the chunk's last
   piece. It equals ``chunk_last`` except before a carry-only last segment,
   whose pieces would otherwise never carry the group's ``chunk_last``. A
   failed descriptor's I/O and an idle chunk never set ``hold`` or ``tail``.
   An I/O that fails later (framing or unit wrap) keeps cutting its units
   with both flags, all pieces failed, so a held block still meets its
   tail.

Piece group (``ing_seq_*``)
   The repacker sends up to ``Lanes`` pieces a cycle, all from one segment, as
   ``group_t`` flags plus a ``piece_t`` and a valid bit per lane. Lanes fill
   from lane 0. ``chunk_first`` marks the group with the chunk's first piece,
   ``chunk_last`` the group with its last piece (the final group of the
   ``last_piece`` segment). ``unit_begin`` and
   ``tq_pop`` apply to the lane 0 piece of a segment's first group.
   ``piece_t.fail`` is set on a piece that holds any byte of a beat that
   failed a framing check. ``group_t.fail`` and ``idle`` copy the segment.
   ``piece_t.hold`` and ``tail`` copy the segment's flags onto its held block
   and its tail, and ``out_last`` is set on the piece the segment's
   ``out_last`` names: its tail, or else its last piece that is not held.

Tweak request (``ctx_twk_req``)
   Three requesters (encrypt planner, decrypt planner, descriptor intake)
   send ``tweak_req_t``. The handshake puts the request into a one-entry skid
   in the tweak generator, and the port's ready is that skid's empty flag.
   The grant reserves the result's place: in the requester's tweak queue for
   a planner, in the first-tweak queue for intake. The planner queues a unit's tweak request in the cycle it queues
   that unit's ``tq_pop`` segment. The request reaches the port from a skid
   buffer, and the segment leaves no earlier than the cycle after the
   request's handshake. Results keep request order.

Tweak queue (``twk_seq_tq``)
   One queue per direction of ``TweakQueueDepth`` entries. Each
   ``tweak_ent_t`` carries E_KT(N), the slot, its generation and key size, a
   failure flag with its error code, and the context and ``N`` it was made
   for, which the sequencer checks at every pop.

Tweak record initialisation (``twk_seq_init``)
   The first tweak of every accepted descriptor, including a failed one, is
   written into the tweak record of the descriptor's direction through this
   port. The tweak generator pulses ``twk_ctx_setup_done`` with the context
   in the cycle after the write is accepted, which clears the context's
   setup-pending bit. A first tweak that failed on its scope or slot reports
   on ``twk_reg_err`` in that same cycle.

Key read (``*_km_*``)
   The reader presents the slot and a read strobe in cycle ``t``; in cycle
   ``t+1`` ``key_rsp_t`` holds the key word and the slot's valid, closing,
   key size and generation as they were in cycle ``t``. Each of the three
   slot RAMs has exactly one reader.

Lane slot for tweaks (``twk_seq_lane_*``)
   The tweak generator drives ``twk_seq_lane_*`` from flops. In the small
   build a valid request takes the write lane's input in that same cycle
   through ``sj_lane_feed``, the lanes' input multiplexer beside the
   sequencer in ``sj_top``, and the write sequencer, which sees
   only ``twk_seq_lane_valid``, counts its own request of that cycle as not
   issued. In the large build the same ports feed the tweak generator's own
   encrypt lane (``g_tweak_lane.u_tweak_lane`` in ``sj_top``). Either way the
   raw cipher output comes back on ``seq_twk_lane_*`` exactly
   ``LaneLatency`` cycles later, wired in ``sj_top`` from the lane output.

Alpha jump (``twk_jump_*``, ``jump_twk_*``)
   The tweak generator offers the head of its first-tweak queue to the jump
   when ``j`` is above 0 and the head has not failed. A request carries the
   encrypted first tweak, ``j`` and a ``JumpTagW``-bit tag (direction,
   context, slot, generation, key size, namespace and epoch), and is taken
   when ``jump_twk_ready`` is high, which is only while the jump is idle. The
   product comes back on ``jump_twk_*`` with its tag and stays until
   ``twk_jump_ready``, which is high while the generator's record skid has
   room. The jump is instantiated in ``sj_top`` rather than in the
   generator, so that the generator stays under the cell count of one layout
   run.

Lane input and output (``seq_lane_*``, ``lane_seq_*``)
   Each sequencer drives valid, block, key size and a ``lane_tag_t`` for the
   lanes of its direction on ``seq_lane_*``, all from its own flops, and
   takes their outputs on ``lane_seq_*``. The key word goes from
   ``km_seq_key`` to every lane of the direction through ``sj_lane_feed``
   without passing the sequencer. There is no ready. A valid input leaves the lane exactly
   ``LaneLatency`` cycles later with its tag. The lanes are instantiated in
   ``sj_top`` rather than in the sequencer, so that the sequencer can be laid
   out as a unit of its own.

Finished pieces (``seq_cts_*``)
   The sequencer sends up to ``Lanes`` finished pieces a cycle as
   ``seq_piece_t`` without a ready. The same flops feed both the stealing
   unit and egress (``seq_eg_*`` at the egress ports). A normal piece carries
   its output after the post-XOR. A ``hold`` piece carries the output of a
   unit's last full block. A ``tail`` piece carries the tail's bytes as they
   came from the repacker (a tail goes through the lane as a marker with a
   zero block, so that it reaches the lane output after the held block). A
   ``recomb`` piece carries the recombined block's output,
   always alone on lane 0. ``chunk_last`` marks the chunk's last piece that
   reaches egress.

Recombined block (``cts_seq_recomb_*``)
   When a tail reaches the stealing unit, it joins the tail's bytes with the
   last ``16 - b`` bytes of the held block and offers the result with a
   valid/ready handshake, with a fail bit that is set when the held block or
   the tail failed. The sequencer keeps the tweak, slot, generation and key
   size of the tail it issued last. It copies the offer in the first cycle
   it is valid, XORing the tweak in, and raises ready from that copy in the
   next cycle, so ready comes from a flop and is never high without valid.
   This relies on an offer staying unchanged until its handshake. The
   sequencer issues the block alone on lane 0 once the key is at the lane
   inputs and an egress credit is free, and checks the key like any piece. After issuing a tail the sequencer issues nothing else
   in its direction until the recombined block has entered the lane, and in
   the small build it also leaves the cycle after it empty. A recombined
   block that fails its key check fails the rest of its I/O, as any piece
   does.

Credits (``eg_seq_credit``, ``cts_seq_credit``)
   The sequencer issues a piece into a lane only while it holds an egress
   credit for it, starting with ``EgressDepth``. Egress returns one credit
   for each piece that leaves its buffer, as a count per cycle, and the
   stealing unit returns one in the cycle after it parks a held block. The
   tail's credit is used for ``C_m`` and the recombined block takes a fresh
   one, so a unit with a tail takes three credits and gives three back, and
   a context waiting for its tail holds none.

``C_m`` (``cts_eg_valid``, ``cts_eg_piece``)
   The stealing unit hands egress only ``C_m``, the held block's first ``b``
   bytes with the tail's byte count and ``chunk_last``, as an
   ``out_piece_t`` straight from its flops. Egress drops ``hold`` and
   ``tail`` pieces from the sequencer and sends a ``recomb`` piece as
   ``C_{m-1}``, a whole block without ``chunk_last``, on lane 0. In the large
   build ``cts_eg_valid`` is high while ``C_m`` waits, and egress puts
   ``C_m`` on the last lane beside ``C_{m-1}``, which the sequencer leaves
   empty. In the small build ``cts_eg_valid`` pulses in the cycle after
   ``C_{m-1}``, which the sequencer also leaves empty, and ``C_m`` goes on
   lane 0. Both pieces are failed when the recombined block failed.

Egress chunk header (``ctx_eg_hdr``)
   The planner sends one ``eg_hdr_t`` for every chunk whose egress byte count
   is nonzero, in chunk order, and before that chunk's first segment. The
   exception is a chunk of an I/O whose unit size is not a multiple of 16
   that lies within its I/O, is not ``bad`` and runs past the end of the unit
   it starts in. Its count is worked out while the chunk is cut, so its
   header is a late one: it follows the first segment and is on the port
   within 10 cycles of it, unless an earlier header is still waiting there. Egress takes the next header when it
   starts a chunk and expects pieces whose bytes add up to ``bytes``, the
   last one tagged ``chunk_last``. Pieces that arrive before their header
   wait in the egress buffer. The planner keeps these headers in a two-entry
   ``sj_head_fifo``, so ``ctx_eg_hdr`` comes straight from the flops of
   entry 0 with no read multiplexer in front of the port.

Context free (``eg_ctx_free``)
   Egress pulses this with the context when the last beat of a chunk with
   ``io_end`` is accepted.

Error reports (``*_reg_err``)
   A unit reports an error with a one-cycle valid and an ``err_rpt_t``. The
   register file records the first code per context.

Records
-------

A record is kept by the unit that reads and writes it, per direction, with
one entry per context in a 1R1W RAM.

.. list-table::
   :header-rows: 1

   * - Record
     - Owner
     - Read
     - Written
   * - plan (``plan_rec_t``)
     - ``sj_ctx``
     - when the planner takes a chunk header
     - by intake at accept, by the planner at the chunk end
   * - carry (``carry_rec_t``)
     - ``sj_ingress``
     - at a ``chunk_first`` segment that is not ``idle``
     - at a ``chunk_last`` segment without ``flush``
   * - tweak (``tweak_rec_t``)
     - ``sj_xts_seq``
     - at a ``chunk_first`` group that is not ``idle``
     - by the tweak generator at accept, by the sequencer at ``chunk_last``
   * - steal (``steal_rec_t``)
     - ``sj_cts``
     - when a ``tail`` piece arrives
     - when a ``hold`` piece arrives

Reads run ahead of the data, so a read can be issued before the writes of
several earlier chunks of the same context have landed, and those chunks need
not be adjacent (chunks X, Y and X again, with a short Y). Every record
therefore has a write buffer in front of its RAM that holds each write until
it lands, and a read is matched against every entry on the context, taking
the youngest match. A read result that is held before use keeps comparing
itself with later writes to its context and takes the newest value, so a
write that is made after the read was issued is not lost either.

Data path of one direction
--------------------------

Ingress registers each beat and writes it into the chunk buffer, which is
bypassed when empty. The chunk's header goes to the planner. The planner
reads the context's plan record and cuts the chunk into segments. The
repacker reads the beats, merges the open bytes of the carry record, and
emits groups of pieces. The sequencer gives each piece its tweak and key,
XORs the tweak in, and issues the piece into a lane. At the lane output it
XORs the same tweak again and hands the piece to egress, which packs pieces
into beats of the egress chunk.

The tweak for lane 0 is T and for lane 1 is T times alpha. The running tweak
advances by alpha once for each piece issued, so a cycle that issues a single
piece advances by alpha and an empty cycle not at all.

A unit with a tail changes this in two places. The tail carries the tweak
that the recombined block will use, and it enters the lane as a marker with
a zero block, while the sequencer keeps its bytes for the stealing unit. In
the encrypt direction the held block takes ``T_{m-1}`` and the tail
``T_m``, as the positions give. In the decrypt direction they swap: the held
block takes its tweak times alpha (``T_m``) and does not advance the running
tweak, so the tail, in the same group or in a later chunk, carries
``T_{m-1}``.

A piece of a failed I/O, of an idle context, or one holding a byte of a
failed beat enters the lane as zeros with its fail tag set, leaves it as
zeros, and egress forces zero again on every piece tagged as failed. A
short piece that is not a unit's tail (the end of a failed I/O, an overrun)
is always a failed piece.

Tweaks
------

Every tweak request goes through one pipeline: the scope resolver gives the
slot for (namespace, epoch, N), the K_T RAM is read, and E_KT(N) is computed.
In the small build the encryption takes a slot in lane 0 of the write
direction, which the write port keeps free with a one-cycle bubble. In the
large build it takes a dedicated encrypt lane. Unit tweaks enter the tweak queue of their direction. First
tweaks enter the first-tweak queue and are then written into the tweak
record.

Units in detail
---------------

Ingress
~~~~~~~

``sj_ing_port`` registers each accepted beat with a failed bit and a
chunk-end bit and checks the framing against the first beat's sideband. After
an early ``tlast`` it inserts the missing zero beats itself, and it sends the
chunk header straight from the registered first beat when the four-entry
header queue is empty. The chunk buffer (``sj_ing_cbuf``) is a 64-entry 1R1W
RAM ring in front of a three-beat flop window. A beat bypasses the RAM when it
is empty, so with an idle engine a beat reaches the repacker two cycles after
it is accepted, and ``s_tready`` counts every beat not yet consumed. The
small build's write port also closes for one cycle whenever the tweak
generator asks for a bubble (``twk_ing_bubble``). The request leaves a flop
of the generator and the port registers it, so ``s_tready`` is low in the
cycle after the request and still depends on the port's own flops only. Zero
beats filled in after an early ``tlast`` wait through the bubble as well,
because they take lane 0 like any other beat.

The repacker (``sj_repack``) holds one segment and emits one group of
``Lanes`` x 16 stream bytes per cycle. Each group is one funnel shift of the
two oldest window beats by a byte offset that changes only between segments,
and on a chunk's first segment the open bytes of the carry record are laid
over the front of the first group. A partial last piece leaves as a short
piece on ``flush`` and otherwise goes back into the carry record at
``chunk_last``, with the failed flag of its bytes in bit 127 (a carry holds
at most 15 bytes, so that bit is free). A segment accepted in cycle ``s``
gives its first group in cycle ``s+2``. The segment port is ready whenever a
one-entry next-segment register is empty, so its ready leaves from a flop. A
segment that arrives while the current one is busy waits there, and one
that arrives as the current one ends goes straight into the segment state. The repacker puts ``hold`` on a
segment's last full piece, ``tail`` on its short piece and ``out_last`` on
the tail, or else on the last piece that is not held, which can sit one
group before the held block.

Context table and planners
~~~~~~~~~~~~~~~~~~~~~~~~~~

Descriptor intake (``sj_ctx_intake``) copies a waiting descriptor into a
register, reads its namespace entry and runs the checks over three cycles,
with the 64-bit range compares split into 32-bit halves. The namespace goes
to the scope resolver in the cycle after the copy, and the resolver answers
from a register in the next cycle. Intake registers the fields of that
answer that the checks use (``entry_q``) before it compares anything,
because a compare straight from the port starts a 16-stage carry chain in
the entry's arrival cycle, and the large context unit's layout has no time
for that. Every check of one descriptor sees this one sample of the entry.
For a unit size that is not a multiple of 16 intake works out
``(16 * j + bytes - 1) mod u`` with a restoring remainder, one 26-bit
compare-subtract a cycle over the 33 dividend bits, plus one cycle for the
end compares. ``desc_ready`` is a flop that rises once the checks are done
and both the first-tweak request register and the plan record register are
empty, so no descriptor output depends on a port input. The handshake then
refuses the descriptor, or accepts it into those registers and sets the
context's busy and setup-pending bits. A free from egress in the same cycle
counts, so the descriptor is accepted. The new plan record waits until a
cycle without a planner write-back, then enters its direction's record
buffer.

The states run as follows, with cycle 0 the first cycle of ``desc_valid``.

.. list-table::
   :header-rows: 1

   * - State
     - Cycle
     - Work
   * - ``IntakeIdle``
     - 0
     - copies the descriptor port into ``desc_q`` in every idle cycle, so the
       copy's enable is the state alone and cycle 0 leaves the descriptor there
   * - ``IntakeLook``
     - 1
     - shows the namespace to the resolver, forms ``bytes - 1``
   * - ``IntakeEntry``
     - 2
     - registers the resolver's answer in ``entry_q``
   * - ``IntakeCompare``
     - 3
     - half-width compares against ``entry_q``
   * - ``IntakeDivide``
     - 4 to 36, unit size not a multiple of 16 only
     - one remainder step a cycle
   * - ``IntakeEnd``
     - 37, likewise
     - end compares on the remainder
   * - ``IntakeDecide``
     - 4, or 38 with the remainder
     - error code, plan record and first-tweak request
   * - ``IntakeOffer``
     - from 5, or from 39, until the handshake
     - ``desc_ready`` once both registers are empty

Each planner (``sj_planner``) has three stages behind a one-entry header
skid. The read stage takes the header from the skid, starts the record read
and classifies the chunk, holding it while its context is setup-pending.
While the skid is empty a header goes through it in the cycle it arrives,
so the skid adds no cycle. A header that the read stage cannot take,
because the stage holds a chunk that is setup-pending or that finds the
hold stage full, waits in the skid, and the port's ready, which is the skid's
empty flag, is low from the next cycle. The ready therefore never waits for
the context lookup behind ``read_go``. The record read starts only when a
header leaves the skid, so the skid entry needs no write-back forwarding.
A one-entry hold stage keeps the prefetched next chunk. The cut stage sends
one segment per cycle, queues a unit's tweak request in the cycle it queues
that unit's ``tq_pop`` segment, and writes the advanced record back with the
chunk's last segment. The tweak request leaves through a skid buffer, so the
cut stage's ``push_ready`` logic does not reach the port, and the ``tq_pop``
segment waits in a three-entry segment queue until the request has left.
The segment queue (``sj_head_fifo``) keeps its oldest entry in entry 0. A
pop moves every entry down one place and a push lands behind the last entry
that stays, so the segment port reads entry 0 with no read multiplexer and
leaves flops.
The write-back is forwarded into the read and hold stages and into the next
load whenever the context matches, so back-to-back chunks of one context
cost no cycle. A chunk's first segment waits until its egress header has
left, unless that header is a late one (below).

An I/O whose unit size is not a multiple of 16 is marked ``steal`` in its
plan record. Its chunks get one segment per unit touched, with ``flush`` and
``tail`` at every unit end and ``hold`` where the unit's last full block
completes, and never fold. A chunk that ends inside the unit it starts in
gets its count at once. The count takes the bytes still open in the unit,
the chunk's own and any that the chunk before left open. A chunk that stays
short of the unit's end counts them up to its last whole block, less a
block held for the tail, and a chunk that ends the unit counts all of them
and a block held earlier. When the count is nonzero, the header goes with
the first segment. A chunk that runs past the
unit's end needs the bytes past that end modulo the unit size. The cut stage
therefore queues its first segment at once, without its header, and latches
the segment's place. Beside the later segments ``sj_planner_count`` reduces
those bytes by greedy shift-subtract (at most eight steps, because a unit has
at least 17 bytes), and the count is ready two cycles after the first
segment plus one for every set bit of the quotient. The header then enters
the egress header queue marked late, and the cut stage loads no other chunk
before that, so the headers stay in chunk order. Such a chunk carries its
first unit's stealing pair, so the blocks of the chunk behind it fall
under the stealing pair exception of the interface specification ("Latency
and throughput") and may lose these cycles. A chunk that stays in its unit
must not make the next one wait, because a 16-byte chunk is cut in one
cycle and the chunk behind it would leave a cycle late. A late header earns the segment port no header credit, and a first
segment that waits for its own header is not offered while a late header is
at the head of the queue. Chunks of whole-block units, and idle, ended and
overrun chunks of any I/O, queue their header with the first segment. An overrun that
finds a held block is cut as the tail followed by the rest of the chunk,
both failed. A chunk for a busy context whose I/O has already ended is treated as
an idle chunk, which keeps a second free from happening. A header held for
setup-pending blocks its direction's header port once the next header has
filled the skid, so a mid-unit start whose
first chunk follows the descriptor at once can hold that direction for the
setup time (up to about 440 cycles behind three other long jumps).

The cut stage's segment builder (``sj_planner_seg``) and the egress count of
a stealing chunk (``sj_planner_count``) sit in their own modules inside
``sj_planner``.

Scope resolver
~~~~~~~~~~~~~~

The namespace table is kept in flops. A commit runs its checks in a small
sequential datapath that subtracts 64-bit values in two 32-bit halves and
computes ``floor((last - first) / m)`` and ``floor(2^limit / unit blocks)``
with two one-bit-per-cycle shift-subtract dividers, so a commit takes about
70 cycles. The unit blocks are ``ceil(unit size / 16)``, registered before
the division starts, so a 17-byte unit counts as two blocks. Resolution is a four-stage pipeline that samples the entry in the
request cycle and compares ``N`` with the range in 32-bit halves. It reduces
``N mod m`` with a tree of modular adders over the constants ``2^k mod m``,
two levels per stage, and takes the linear slot from the low byte of the two
key indices.

The two table lookups, one for the register file (``reg_scope_ns`` to
``scope_reg_entry``) and one for descriptor intake (``ctx_scope_ns`` to
``scope_ctx_entry``), are registered in the resolver and reset to zero,
which reads as a disabled entry. Without the register each would be a path
from an input port to an output port of ``sj_scope``, and the half-cycle
port budgets of the unit's layout leave no time for that. An answer
therefore shows the table of the cycle in which the namespace was
presented, before any write at the end of that cycle. A commit or disable
that writes the table at the end of the lookup cycle is caught later by the enable and epoch checks at every unit,
which is what the specification asks of a change that completes after the
checks start.

The register file reads ``NS_STATE`` from ``scope_reg_entry``, which
follows ``NS_SEL`` one cycle late. Software cannot see the lag. A write to
``NS_SEL`` lands at the end of its second access cycle, and the next access
is decoded two cycles after that, when the register already holds the entry
of the new namespace. In the same way a commit or disable clears
``NS_CMD`` busy in the cycle its write reaches the table, and any later read
of ``NS_STATE`` is decoded at least three cycles on.

Tweak generator
~~~~~~~~~~~~~~~

The generator grants one of its three requesters per cycle in round robin,
only when the destination queue has an unreserved entry, so the pipeline
never stalls and results keep grant order. Each requester comes in through a
one-entry skid (``sj_ready_skid``). While the skid is empty a request goes
straight to the arbiter, so a request that finds room is granted in the
cycle of its handshake, and one that does not waits in the skid. A granted
request goes through the resolver, a register on the resolver's response,
the K_T read and one encryption in the write lane (or in its own lane in the
large build), and reaches the head of its queue 39 cycles after the grant in
the small build and 37 in the large build. We register the resolver's
response because the generator and the resolver are laid out apart, and a
path from the resolver's output straight to the key manager's read port
would have to cross both units in one cycle.

In the small build every encryption takes lane 0 of the write direction in
a slot that the write port keeps free. In the cycle after the grant of a
request that did not arrive failed, the generator raises ``twk_ing_bubble``
from a flop. The port registers it and closes for one cycle, and the job
waits two cycles (``TweakSlotDelay``) ahead of the resolver, so that it
enters lane 0 exactly 8 cycles (``IngressIssueCycles``) after the port's
bubble. Eight cycles is the path of a block that just meets the 40-cycle
latency, which is that of a chunk's first beat: taken in cycle ``t``, it
waits for its segment, which reaches the repacker in ``t+5``, and the
sequencer takes the group in ``t+6`` and issues it in ``t+8``. The later
beats of a chunk streamed at one a cycle follow at the same distance, with
three beats queued in the chunk buffer. No block that meets the target
issues more than 8 cycles after its beat, so a block taken before the bubble
has left lane 0's input when the tweak encryption enters. A block taken
after it may reach lane 0 in the tweak's cycle, because the bubble let the
chunk buffer drain by a beat, and the sequencer then issues it a cycle
later (see below), which leaves it 8 cycles after its beat. The encryption
therefore costs a block nothing but the cycle it spent at the port, which
the latency does not count. For example, when the port takes a beat in every
cycle but a bubble in cycle 100, the beat of cycle 99 issues in 107, the
tweak encryption in 108 and the beat of cycle 101 in 109. With the slot one
cycle earlier the beat of cycle 99 would lose a cycle, and with the slot one
cycle later so would a chunk's first beat taken in cycle 101. A job that
fails on its scope or slot leaves its bubble unused. The K_T read stays in
the cycle before the lane issue, so no key waits in the added stages, and a
zeroize meets no more copies of the key than in the large build.

While a request is in the lane, its result (requester, context, namespace,
epoch, unit, slot, generation, key size and error code, 129 bits) waits in a
table (``sj_ram_1r1w``) instead of a shift register beside the lane. Only a
valid bit per lane stage stays in flops. A result is written one cycle after
the key read and read back one cycle before the lane returns its tweak, so
at most 28 are stored at once. The table has 64 entries anyway, because a
smaller one would stay in flops rather than map onto the register-file
macros.

The lane's tweak and the table word are registered once, and each queue
(``sj_tweak_queue``) counts its push in the usual cycle but stores the entry
from those registers a cycle later. In that cycle a queue whose head is the
new entry reads it from the registers, so the queue behaves at its ports
like ``sj_fifo``. Otherwise the head comes from a register of its own, which
loads the next entry on a pop, so the queue ports and the jump's inputs leave
a flop through a single select instead of a read multiplexer. The starting
block of a first tweak goes into its queue the same way, with a flag for
``j`` above 0 computed at the grant. This way the lane's tweak port reaches
128 flops instead of the 2,560 tweak flops of the three queues. A flop that
an input port reaches through little logic fails hold after the clock tree
unless buffers are placed in front of it.
The lane key register still takes K_T straight from the key manager, because
the lane needs the key in the cycle after the read and the generator may not
pass it from port to port.
First tweaks wait in a four-entry queue. A head with ``j``
above 0 goes through the jump (``sj_tweak_jump``, beside the generator in
``sj_top``), which multiplies by ``alpha^(2^k)`` for each set bit ``k`` of
``j`` from a generated table of 20 constants, using a digit-serial GF(2^128)
multiplier that takes 32 bits a cycle (``sj_gf128_mul``). A jump takes
``3 + 5 * popcount(j)`` cycles, at most 103, and ``j = 0`` skips it. The
jump's product, or a head that skips the jump, enters a two-entry record
skid (``sj_skid``) that drives the record port from flops. Setup done
follows the record write by one cycle, so a start at ``j = 2^20 - 1`` on an
idle generator of the large build sets up 142 cycles after its grant (37 to
the queue head, 103 in the jump and 2 through the skid and the setup
register), and one of the small build 144. A first tweak
that failed on its scope or slot reports its code in the same cycle as its
setup done, because the sequencer finds the record already failed.

XTS lane sequencer
~~~~~~~~~~~~~~~~~~

The sequencer is a three-stage pipeline in front of free-running lanes,
which sit beside it in ``sj_top``. It is laid out as a unit of its own, so no
input port may reach an output port through logic alone. The group and the
tweak queue entry therefore arrive through a one-entry ready skid each
(``sj_ready_skid``), whose ready is a flop, and the lane requests, the key
read and the recombined block's ready are all decided from flops. A beat
passes the skid in the cycle it arrives unless stage 0 is stalled, so the
skids add no cycle.

Stage 0 takes a group from its skid only when it holds a credit for every
piece, the entry skid has the entry a ``tq_pop`` group needs, and stage 1
can move on. It pops the entry and reads the tweak record for a chunk's
first group. Stage 1 builds the unit state from that record, or from the
running state for later groups of the chunk, applies a popped queue entry,
checks the namespace epoch at a unit start, XORs T and T times alpha into
the pieces and reads the unit's key. Stage 2 requests the lanes, and the key
word answers at the lane inputs in the next cycle straight from the key
manager. A failed piece enters as a zero block. A chunk's first group that
finds its own context's chunk end in stage 2 takes the record from there,
because the record buffer sees that write only after the read. A group
taken from its skid in cycle ``t`` leaves on ``seq_cts`` in cycle ``t+31``.

Stage 2 issues only when last cycle's key read was of its own slot. We
assume that a planned issue goes ahead, so stage 1 reads its key while stage
2 issues. The key read, the lane valids and lane 0's choice between stage 2
and the recombined block are worked out a cycle early from the next state of
the pipeline and registered. Lane 0 has a request register of its own for
this, and the other lanes take their request straight from stage 2. The lane
requests and the key read therefore leave flops, except the key slot, which
passes one 2:1 multiplexer. The slot that a chunk's first group reads comes
from a flop copy of the records' slot fields (``NumCtx`` entries of
``SlotW`` bits, written with every record write), because the record RAM
answers too late for the port. The read leaves out the record's failed bit,
the scope check and the key check, which are also known too late. A unit
that has failed on one of them may therefore still read its key, and wait a
cycle for it when the read was lost, but its pieces leave as zeros as
before. In the small build's write direction the sequencer sees the write
port's bubble requests as well, delays each by ``IngressIssueCycles`` flops
and plans no issue into the lane 0 slot that the bubble made. A group that
would have issued there runs at least a cycle ahead of the latency target,
because a group at the target finds that slot free, and it waits one cycle.
The group right after a bubble is often such a group, since the bubble lets
the chunk buffer drain by a beat.
Losing the lane after a planned issue would cost it two when the group
behind it has another slot, since stage 2 then reads its key again. The
generator always asks for the bubble, so a tweak encryption meets a planned
issue only in the sequencer's own testbench and proof, which still cover
that case. The key check (valid, not
closing, generation and key size) sees the response in the issue cycle. Its
result rides the 28-stage delay line beside each lane with the tweak and is
applied at the post-XOR, where a failed piece leaves as zeros. The key
manager already zeroes the key word of a slot that is not valid or is
closing.

A tail enters its lane as a marker with a zero block and needs no key of its
own. When it issues, a side register keeps its bytes, its tweak, its context
and its unit's slot, generation, key size, namespace and epoch, and at the
lane exit the marker picks its bytes up again. From that cycle on, stage 2
issues nothing, stage 0 keeps one credit back, and we read the tail's key in
every cycle. The recombined block is copied into a register of its own and
enters lane 0 alone in the next cycle when a credit is left and no tweak
request takes the lane. That is the cycle of its handshake, when nothing
holds it, and it leaves on ``seq_cts`` 29 cycles later. The
small build leaves the cycle after it empty as well, for ``C_m``. A
recombined block that fails its key check reports code 13 and takes one more
cycle, in which every stage holds and we write a failed tweak record for its
context, set the failed bit of the running state when that state is still
its I/O's, and fail a group of its context that waits in stage 2. Later
groups of the I/O then find the failure through the usual record and
running-state paths.

The sequencer is split into four modules. ``sj_xts_seq`` holds the other
three and the pipeline's control. Stage 1, from its register to the contents
of stage 2, is a module of its own (``sj_seq_unit``), which takes the stage 2
struct as a type parameter.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sj_xts_seq``
     - ingress and tweak queue skids, stage 0 with the credits, the valid
       bits of stages 1 and 2, the stage 2 register and key check, the
       planned key reads and lane requests, error reports
   * - ``sj_seq_unit``
     - stage 1 register, tweak record and its slot copy, running unit
       state, namespace check, failure bits, tweak per lane with the
       held-block swap, next running tweak, stage 2 contents, and the slot
       that stage 1 will read next cycle
   * - ``sj_seq_steal``
     - side register of the waiting tail, recombined block and its take
   * - ``sj_seq_exit``
     - delay lines beside the lanes and the post-XOR

AES lanes
~~~~~~~~~

Each lane is 14 round modules in a row, two pipeline stages a round, so a
block leaves exactly 28 cycles after it enters. ``sj_lane_ctl`` carries the
valid bits and tags beside the data, and its per-stage enables gate the data
flops, which have no reset. The first stage of a round holds the 16 state
S-boxes and the 4 key S-boxes, with the initial AddRoundKey folded into
round 1. The second holds ShiftRows and MixColumns (InvMixColumns in the
decrypt lane), AddRoundKey and the XOR part of the key step. The key step of
both lanes, SubWord included, is one module (``sj_aes_key_step``) with the
direction as a parameter. Every stage carries a 256-bit key window, the
previous and current round key for AES-256 and the last round key for
AES-128, so each round expands its own key from the block's key (backward in
the decrypt lane) and consecutive blocks can change key and size with no
bubble. AES-128 blocks take their final round in round 10 and pass unchanged
through rounds 11 to 14. The S-boxes invert in GF((2^4)^2), with the affine
map folded into the basis changes.

The state flops load only with a block, but the key window and the key
S-box output load zeros in every cycle that brings no block. A stage that
holds no block therefore holds no key, and the last blocks of a slot leave
nothing of its round keys behind once they have passed, even when no other
block follows them. This costs an AND gate in front of each key flop and no
cycle.

Ciphertext stealing
~~~~~~~~~~~~~~~~~~~

``sj_cts`` sits beside the sequencer and egress of each direction. Normal
pieces do not pass through it. They go from the sequencer's output flops
straight to egress, so that the stealing unit has no path from an input port
to an output port and adds no cycle. A held block is written into the steal
record, a ``steal_rec_t`` per context in a 1R1W RAM behind the same write
buffer as the other records, and a context bit in flops marks it as parked.
Its credit goes back from a flop in the next cycle. The sequencer is one
credit short for that cycle, which does not slow it down because a held block
comes at most once per unit. A tail reads the record in the cycle it arrives,
so a held block beside it on lane 0 or one still in the write buffer is found.
One cycle later we join the two into the recombined block and keep ``C_m``,
and the cycle after that the offer is valid. The same unit serves both
directions because they differ only in the tweaks.

A tail whose context has no parked block, which can only happen after a
reset, offers a failed pair, so nothing from before the reset leaves. A
failed pair offers zeros, and a failed ``C_m`` leaves as zeros too. Only one
stealing pair is out in a direction at a time, so one register holds
``C_m``.

Egress
~~~~~~

Egress first merges the sequencer's pieces with ``C_m`` as described for the
``cts_eg_*`` port, with no register, and packs the result from index 0 into a
buffer of ``EgressDepth`` pieces. The buffer is held in ``Lanes`` 1R1W banks
with piece slot ``s`` in bank ``s mod Lanes``, in front of a window of
``4 * Lanes`` flop entries. While the RAM is empty, pieces go straight into the
window, so an idle engine sees 3 cycles from a piece's arrival to its beat on
``m_tvalid``. The packer's first stage takes up to ``Lanes`` pieces of one
chunk from the window, stopping at ``chunk_last``, zeroes bytes past each
piece's length and every byte of a failed piece, and returns one credit per
piece taken. Its second stage appends that group to the bytes held over from
earlier groups and sends a beat whenever a full beat is ready or the chunk
ends. Each beat takes its sideband from the head of the header queue and
leaves through a skid buffer. The second stage starts a chunk only once its
header is in the queue, so the pieces of a stealing chunk that arrive before
their late header wait in the buffer, and the first stage holds at most one
group of them. The context-free pulse follows the accepted
I/O-end beat by one cycle.

Key manager
~~~~~~~~~~~

K, K_T and the reverse material sit in three ``NumSlots`` x 256 1R1W RAMs, one
reader each, and a single row write port serves all three so that every row
of a slot is written in the cycle its state changes. Slot state is kept in
flops and registered beside each read. The register file's view of the slot
chosen by ``SLOT_SEL`` is a flop as well. It is loaded with that slot's next
state, so a load, a zeroize or a slot starting to close shows in
``SLOT_STATE`` in the same cycle as in the state flops. Only a new select
reaches the view a cycle late, and no APB read is decoded that early. The key
bits of a response are zero except in the cycle that answers a read of a slot
that was valid and not closing when it was read, so an idle port shows zeros
whatever word its RAM still holds at the output. Each half of the key has
its own gate flop, and the upper half also requires an XTS-AES-256 slot
(the upper half of a 128-bit slot's row is zero), so that no flop drives
more than 128 gates on the way to the output port.

A load checks the command in the cycle the register file's pulse arrives.
The check result, the slot and the key size go into flops, and the load
state leaves idle at once, for a start state when every check passed or for
done with the refusal code. The start state alone starts the unwrap engine
in the next cycle, so the engine's load enables, which reach about 1,500
flops, fan out from a register and not from the command port. In that cycle
the engine takes ``rot_kek`` and the wrapped words. The register file cannot
apply another write to the wrapped words before the next cycle, so they are
still those of the command. The engine unwraps in an iterative
AES-256 inverse cipher at two cycles a round, whose round keys run backward
from the last two KEK round keys found by one forward expansion per load.
The same key step then expands K into the reverse material. The cycle in
which the engine takes ``rot_kek`` is the start cycle, ``L + 2`` where
``L`` is the load's command cycle as in the interface specification ("Key
slots"). That section gives the cycle in which the load ends, by writing
the slot row or by the unwrap finding result 2 or 3.

A zeroize marks the slot closing at once and writes zeros after
``ZeroizeDrain`` cycles, taking the write port ahead of a waiting commit. The
RAMs keep the last word read at their outputs, so in the cycle after the
write each port that has no read of its own reads the zeroed row, and the
zeroize is done 38 cycles after its start.

The start cycle changes no outcome of a load that meets a zeroize. A zeroize
of the slot that is taken in the same cycle as the load is seen by the
checks, which refuse the load as occupied. From the start cycle on, the load
state holds the slot and a zeroize of it aborts the load. One taken in the
start cycle itself lets the engine take the key, which the abort clears in
the next cycle like any other. A second load cannot meet the first, because
the load busy bit is high from the cycle after the key manager takes the
command, before any access can decode another, and the register file
refuses the next command.

The unwrap engine clears every register that held key material or KEK
round keys when a load ends, whatever its result. A zeroize of the slot
being loaded aborts the load at once, and the engine is cleared in the next
cycle. The row write and the engine clear are driven from flops only,
because the zeroize command arrives late in the cycle from the register
file. A zeroize that arrives in the very cycle of the row write therefore
lets the write happen, but the load still reports aborted, the slot stays
invalid and closing, and the zero write overwrites the row.

Registers
~~~~~~~~~

``sj_regs`` takes every APB access through three registered steps, so no
APB input reaches an output port or another unit in the cycle it arrives.
The setup phase captures the word address, ``pwrite``, ``pwdata`` and
``pstrb``. In the first access cycle the register file decodes the captured
address, selects the read data, checks a write (command busy, strobes,
read-only or missing register) and loads ``prdata``, ``pslverr`` and
``pready`` into flops. In the second access cycle those flops answer, and a
write that was not refused updates its register at the end of that cycle.
Status read in the first access cycle is what software sees, so a read that
starts right after a command already shows the command's unit busy.

.. list-table::
   :header-rows: 1

   * - Cycle
     - APB
     - Register file
   * - 1
     - setup, ``psel`` high and ``penable`` low
     - captures the access
   * - 2
     - access, ``pready`` low
     - decodes and loads the response flops
   * - 3
     - access, ``pready`` high
     - answers and applies a write
   * - 4
     - next setup or idle
     - a command pulse reaches its unit

A command leaves as a one-cycle pulse from a flop in the cycle after the
write is applied, together with its operands, which also come from flops
(the slot and key size of ``SLOT_CMD``, the key staging registers,
``NS_SEL`` and the namespace staging registers). The key manager and the
scope resolver therefore start one cycle after the write. Under full
traffic ``zeroize_traffic`` sees the zeroize done at most 42 cycles after
its command, polling included. A command that its unit cannot take is answered with
``PSLVERR`` and dropped. The busy inputs alone decide this, because the
pulse of the previous command has reached its unit before the next access
is decoded.

The per-context error codes are flops, one per context, and the first report
for a context wins until software clears it.
