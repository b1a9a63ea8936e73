// Contract of the plan segment port (ctx_ing_seg) as the repacker sees it.
// We keep each context's place in its I/O from the plan record that intake
// writes and the segments that have left, and check every segment against
// it: chunk order, own context, byte counts, unit, open bytes and the marks
// the place calls for. The outputs give the chunk's egress byte count for
// the egress header contract, and whether its header may follow its first
// segment, as for a chunk of a stealing I/O that is cut normally.
`include "sj_contract.svh"

module sj_seg_contract
  import sj_pkg::*;
#(
    parameter  bit Assume     = 1'b0,
    parameter  int NumCtx     = 64,
    parameter  int ChunkDepth = 8,
    localparam int ChunkCntW  = $clog2(ChunkDepth) + 1,
    localparam int EgBytesW   = ChunkBytesW + 1
) (
    input logic clk,
    input logic rst_n,

    // Chunk headers taken by the planner
    input logic       hdr_valid,
    input logic       hdr_ready,
    input chunk_hdr_t hdr,

    // Plan record of an accepted descriptor of this direction
    input logic                 start_valid,
    input logic                 start_ready,
    input logic      [CtxW-1:0] start_ctx,
    // Namespace, epoch and block of the record are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input plan_rec_t            start_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Segments
    input logic seg_valid,
    input logic seg_ready,
    input seg_t seg,

    // Chunk that the segment on the port belongs to
    output logic                 chunk_begin,
    output logic                 chunk_done,
    output logic [     CtxW-1:0] chunk_ctx,
    output logic [ EgBytesW-1:0] chunk_eg_bytes,
    output logic                 chunk_io_end,
    output logic                 chunk_hdr_late,
    output logic [ChunkCntW-1:0] chunks_open,

    // Contexts with bytes of their I/O still to come
    output logic [NumCtx-1:0] io_open
);

  localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int PtrW = (ChunkDepth > 1) ? $clog2(ChunkDepth) : 1;
  localparam int PosW = UnitBytesW + 1;

  // Place of a context in its I/O: the bytes left in the I/O and in the
  // current unit, and the open bytes of an incomplete block or tail that the
  // next chunk starts with.
  typedef struct packed {
    logic [IoBytesW-1:0]   left;
    logic [UnitBytesW-1:0] unit_bytes;
    logic [UnitBytesW-1:0] unit_left;
    logic [OpenBytesW-1:0] open_bytes;
    logic [UnitW-1:0]      unit;
    logic                  steal;
    logic                  failed;
    logic                  begun;
    logic                  io_first;
    logic                  fail_unknown;
    logic                  gen;
  } place_t;

  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   bad;
    logic                   gen;
  } chunk_t;

  logic hdr_fire;
  logic seg_fire;
  logic start_fire;

  assign hdr_fire   = hdr_valid && hdr_ready;
  assign seg_fire   = seg_valid && seg_ready;
  assign start_fire = start_valid && start_ready;

  place_t place_q[NumCtx];

  // Chunk headers in order, the head being the chunk on the segment port
  chunk_t chunk_q[ChunkDepth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [ChunkCntW-1:0] count_q;
  chunk_t head;
  logic hdr_gen;

  assign head = chunk_q[rd_ptr_q];
  assign hdr_gen = (32'(hdr.ctx) < NumCtx) ? place_q[hdr.ctx[IndexW-1:0]].gen : 1'b0;

  // Chunk in progress
  logic mid_q;
  logic live_q;
  logic over_q;
  logic wrap_q;
  logic io_end_q;
  logic hdr_late_q;
  logic [ChunkBytesW-1:0] rem_q;
  logic [EgBytesW-1:0] eg_sum_q;
  logic pieces_seen_q;
  logic egress_seen_q;
  logic last_piece_seen_q;
  logic out_last_seen_q;

  // Class of the chunk, taken at its first segment. A chunk whose header was
  // taken before its context's plan record was written may go either way in
  // the planner, so we follow the segment's idle bit then.
  logic first;
  logic in_range;
  logic [IndexW-1:0] index;
  place_t place;
  logic raced;
  logic live;
  logic over;
  logic [ChunkBytesW-1:0] rem;

  assign first = !mid_q;
  assign in_range = 32'(head.ctx) < NumCtx;
  assign index = head.ctx[IndexW-1:0];
  assign place = place_q[index];
  assign raced = in_range && head.gen != place.gen;
  assign live     = first ? (in_range && !head.bad && place.left != '0 && (!raced || !seg.idle)) :
                            live_q;
  assign over = first ? (live && IoBytesW'(head.bytes) > place.left) : over_q;
  assign rem = first ? head.bytes : rem_q;

  // Expected segment
  logic cut;
  logic failed_mode;
  logic at_max;
  logic wrap_mode;
  logic wrap_now;
  logic [PosW-1:0] unit_rest;
  logic [PosW-1:0] tail_bytes;
  logic in_unit;
  logic seg_end;
  logic [PosW-1:0] spill;
  logic fold;
  logic split;
  logic past_held;
  logic exp_last;
  logic [ChunkBytesW-1:0] exp_bytes;
  logic [OpenBytesW-1:0] exp_open;
  logic exp_flush;
  logic exp_hold;
  logic exp_tail;
  logic exp_begin;
  logic exp_tq_pop;
  logic exp_fail;
  logic [EgBytesW-1:0] open_sum;
  logic [EgBytesW-1:0] full_pieces;
  logic short_piece;
  logic pieces;
  logic egress_pieces;
  logic [EgBytesW-1:0] seg_eg;

  // The planner takes a raced bad chunk as bad or as idle, and only the first
  // sets the record's failed bit. So the I/O stays failed when its record
  // was, and otherwise its next segment tells us which way it went.
  logic failed;

  assign failed      = place.failed || (place.fail_unknown && seg.fail);
  // A unit past 2^64 - 1 fails the rest of the I/O. Without a tail the
  // chunk's remaining bytes then leave as one failed segment.
  assign at_max      = &place.unit;
  assign failed_mode = live && first && !over && failed && !place.steal;
  assign wrap_mode   = live && !first && !over && wrap_q && !place.steal;
  assign cut         = live && !over && !failed_mode && !wrap_mode;
  assign wrap_now    = at_max && seg_end && !(in_unit && IoBytesW'(rem) == place.left);
  assign unit_rest   = PosW'(place.unit_left);
  assign tail_bytes  = PosW'(place.unit_bytes[3:0]);
  assign in_unit     = PosW'(rem) <= unit_rest;
  assign seg_end     = PosW'(rem) >= unit_rest;
  assign spill       = PosW'(rem) - unit_rest;
  assign fold        = !place.steal && !in_unit && spill < PosW'(16);
  assign past_held   = unit_rest <= tail_bytes;
  assign split       = first && over && place.steal && past_held;

  always_comb begin
    exp_last  = 1'b1;
    exp_bytes = rem;
    exp_open  = '0;
    exp_flush = 1'b1;
    exp_hold  = 1'b0;
    exp_tail  = 1'b0;
    exp_fail  = 1'b1;
    if (live) begin
      exp_open = place.open_bytes;
    end
    if (split) begin
      exp_last  = 1'b0;
      exp_bytes = ChunkBytesW'(unit_rest);
      exp_tail  = 1'b1;
    end else if (failed_mode || wrap_mode) begin
      exp_flush = IoBytesW'(rem) == place.left;
    end else if (cut) begin
      exp_last  = in_unit || fold;
      exp_bytes = exp_last ? rem : ChunkBytesW'(unit_rest);
      exp_flush = (place.steal && seg_end) || (exp_last && IoBytesW'(rem) == place.left);
      exp_hold  = place.steal && !past_held && (seg_end || unit_rest <= PosW'(rem) + tail_bytes);
      exp_tail  = place.steal && seg_end;
      exp_fail  = failed;
    end
  end

  // Pieces of the segment, and the bytes they bring to egress: a held block
  // leaves later with its tail, as the recombined block
  assign open_sum = EgBytesW'(exp_open) + EgBytesW'(exp_bytes);
  assign full_pieces = open_sum >> 4;
  assign short_piece = exp_flush && open_sum[3:0] != '0;
  assign pieces = full_pieces != '0 || short_piece;
  assign egress_pieces = full_pieces + EgBytesW'(short_piece) > EgBytesW'(exp_hold);
  assign seg_eg        = (exp_flush ? open_sum : {full_pieces[EgBytesW-5:0], 4'b0000}) -
                         (exp_hold ? EgBytesW'(16) : '0) + (exp_tail ? EgBytesW'(16) : '0);

  assign exp_begin = cut && !place.begun && pieces;
  assign exp_tq_pop = exp_begin && !place.io_first && !failed;

  // Chunk outputs
  assign chunk_begin = seg_fire && first;
  assign chunk_done = seg_fire && exp_last;
  assign chunk_ctx = head.ctx;
  assign chunk_eg_bytes = eg_sum_q + seg_eg;
  assign chunk_io_end = first ? over || (live && IoBytesW'(rem) == place.left) : io_end_q;
  assign chunk_hdr_late = first ? cut && place.steal && !in_unit : hdr_late_q;
  assign chunks_open = count_q;

  // Chunk order, context and byte counts
  `SJ_CONTRACT(seg_has_chunk, !seg_valid || count_q != '0)
  `SJ_CONTRACT(chunks_bounded, !hdr_fire || count_q < ChunkCntW'(ChunkDepth))
  `SJ_CONTRACT(seg_own_ctx, !seg_valid || seg.ctx == head.ctx)
  `SJ_CONTRACT(seg_chunk_first, !seg_valid || seg.chunk_first == first)
  `SJ_CONTRACT(seg_chunk_last, !seg_valid || seg.chunk_last == exp_last)
  `SJ_CONTRACT(seg_bytes_in_place, !seg_valid || seg.seg_bytes == exp_bytes)
  `SJ_CONTRACT(seg_not_empty, !seg_valid || seg.seg_bytes != '0)
  `SJ_CONTRACT(seg_idle, !seg_valid || seg.idle == !live)

  // Place in the unit. The rest of an overrun after a held block's tail lies
  // past the I/O end and belongs to no unit.
  `SJ_CONTRACT(seg_open, !seg_valid || seg.open_bytes == exp_open)
  `SJ_CONTRACT(seg_unit, !seg_valid || !live || (over && !first) || seg.unit == place.unit)
  `SJ_CONTRACT(seg_flush, !seg_valid || seg.flush == exp_flush)
  `SJ_CONTRACT(seg_hold, !seg_valid || seg.hold == exp_hold)
  `SJ_CONTRACT(seg_tail, !seg_valid || seg.tail == exp_tail)
  `SJ_CONTRACT(seg_unit_begin, !seg_valid || seg.unit_begin == exp_begin)
  `SJ_CONTRACT(seg_tq_pop, !seg_valid || seg.tq_pop == exp_tq_pop)
  `SJ_CONTRACT(seg_fail, !seg_valid || seg.fail == exp_fail)

  // last_piece goes on the last segment with a piece, or on the last segment
  // of a chunk without any, and out_last on the last segment with a piece
  // that reaches egress
  `SJ_CONTRACT(last_piece_has_piece,
               !seg_valid || !seg.last_piece || pieces || (exp_last && !pieces_seen_q))
  `SJ_CONTRACT(last_piece_is_last, !seg_valid || !last_piece_seen_q || (!seg.last_piece && !pieces))
  `SJ_CONTRACT(last_piece_once, !seg_valid || !exp_last || last_piece_seen_q || seg.last_piece)
  `SJ_CONTRACT(out_last_has_egress, !seg_valid || !seg.out_last || egress_pieces)
  `SJ_CONTRACT(out_last_is_last,
               !seg_valid || !out_last_seen_q || (!seg.out_last && !egress_pieces))
  `SJ_CONTRACT(
      out_last_once,
      !seg_valid || !exp_last || ((out_last_seen_q || seg.out_last) == (egress_seen_q || egress_pieces)))

  // A segment that waits keeps its value
  logic wait_q;
  seg_t seg_wait_q;

  `SJ_CONTRACT(seg_held, !seg_valid || !wait_q || seg == seg_wait_q)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else if (seg_valid) begin
      wait_q <= !seg_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      seg_wait_q <= seg;
    end
  end

  // Header queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (hdr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (chunk_done) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + ChunkCntW'(hdr_fire) - ChunkCntW'(chunk_done);
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      chunk_q[wr_ptr_q] <= '{ctx: hdr.ctx, bytes: hdr.bytes, bad: hdr.bad, gen: hdr_gen};
    end
  end

  // Chunk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q             <= 1'b0;
      live_q            <= 1'b0;
      over_q            <= 1'b0;
      wrap_q            <= 1'b0;
      io_end_q          <= 1'b0;
      hdr_late_q        <= 1'b0;
      rem_q             <= '0;
      eg_sum_q          <= '0;
      pieces_seen_q     <= 1'b0;
      egress_seen_q     <= 1'b0;
      last_piece_seen_q <= 1'b0;
      out_last_seen_q   <= 1'b0;
    end else if (seg_fire) begin
      mid_q             <= !exp_last;
      live_q            <= live;
      over_q            <= over;
      wrap_q            <= at_max;
      io_end_q          <= chunk_io_end;
      hdr_late_q        <= chunk_hdr_late;
      rem_q             <= rem - exp_bytes;
      eg_sum_q          <= exp_last ? '0 : chunk_eg_bytes;
      pieces_seen_q     <= !exp_last && (pieces_seen_q || pieces);
      egress_seen_q     <= !exp_last && (egress_seen_q || egress_pieces);
      last_piece_seen_q <= !exp_last && (last_piece_seen_q || seg.last_piece);
      out_last_seen_q   <= !exp_last && (out_last_seen_q || seg.out_last);
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_io_open
    assign io_open[c] = place_q[c].left != '0;
  end

  // Places. A new plan record restarts its context; a segment moves it on.
  for (genvar c = 0; c < NumCtx; c++) begin : g_place
    place_t next;
    logic   here;

    assign here = seg_fire && in_range && index == IndexW'(c);

    always_comb begin
      next = place_q[c];
      if (here && first && head.bad && place.left != '0) begin
        if (raced) begin
          next.fail_unknown = !place.failed;
        end else begin
          next.failed = 1'b1;
        end
      end
      if (here && live) begin
        next.failed       = failed;
        next.fail_unknown = 1'b0;
        if (split) begin
          next.unit_left  = place.unit_bytes;
          next.open_bytes = '0;
          next.begun    = 1'b0;
          next.io_first = 1'b0;
        end else if (over) begin
          next.left   = '0;
          next.failed = 1'b1;
        end else if (failed_mode || wrap_mode) begin
          next.failed     = 1'b1;
          next.left       = place.left - IoBytesW'(rem);
          next.open_bytes = place.open_bytes + rem[3:0];
        end else begin
          next.left = place.left - IoBytesW'(exp_bytes);
          if (seg_end) begin
            next.unit       = at_max ? place.unit : place.unit + 1'b1;
            next.failed     = failed || wrap_now;
            next.unit_left  = place.unit_bytes - (fold ? UnitBytesW'(spill) : '0);
            next.open_bytes = fold ? spill[3:0] : '0;
            next.begun      = 1'b0;
            next.io_first   = 1'b0;
          end else begin
            next.unit_left  = place.unit_left - UnitBytesW'(exp_bytes);
            next.open_bytes = place.open_bytes + exp_bytes[3:0];
            next.begun    = place.begun || exp_begin;
            next.io_first = place.io_first && !exp_begin;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        place_q[c] <= '0;
      end else if (start_fire && start_ctx == CtxW'(c)) begin
        place_q[c].left         <= start_rec.io_left;
        place_q[c].unit_bytes   <= start_rec.unit_bytes;
        place_q[c].unit_left    <= start_rec.unit_left;
        place_q[c].open_bytes   <= start_rec.open_bytes;
        place_q[c].unit         <= start_rec.unit;
        place_q[c].steal        <= start_rec.steal;
        place_q[c].failed       <= start_rec.failed;
        place_q[c].begun        <= start_rec.unit_begun;
        place_q[c].io_first     <= start_rec.io_first;
        place_q[c].fail_unknown <= 1'b0;
        place_q[c].gen          <= !place_q[c].gen;
      end else begin
        place_q[c] <= next;
      end
    end
  end

endmodule
