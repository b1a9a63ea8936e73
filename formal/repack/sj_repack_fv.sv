// Formal harness for the repacker: segments under the plan segment contract,
// the window under its own contract, one tracked byte through to the groups
module sj_repack_fv
  import sj_pkg::*;
#(
    parameter  int Lanes      = 1,
    parameter  int NumCtx     = 4,
    localparam int BeatW      = Lanes * BlockW,
    localparam int BeatBytes  = BeatW / 8,
    localparam int ShiftW     = $clog2(BeatBytes),
    localparam int LaneW      = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int LaneShift  = $clog2(Lanes),
    localparam int IndexW     = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int PlaceW     = 8,
    localparam int AddrW      = 10,
    localparam int BeatIdxW   = AddrW - ShiftW,
    localparam int PosW       = ChunkBytesW + 1,
    localparam int MaxChunk   = 64,
    localparam int SerialW    = 3,
    localparam int OrderDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Segments
    input logic ctx_ing_seg_valid,
    input seg_t ctx_ing_seg,

    // Window
    input logic [1:0]            cbuf_rpk_count,
    input logic [1:0][BeatW-1:0] cbuf_rpk_data,
    input logic [1:0]            cbuf_rpk_failed,
    input logic [1:0]            cbuf_rpk_last,

    input logic seq_ing_ready,

    // Tracked byte
    input logic              pick,
    input logic              pick_entry,
    input logic [ShiftW-1:0] pick_byte,
    input logic [       7:0] pick_value
);

  logic               ing_ctx_seg_ready;
  logic   [      1:0] rpk_cbuf_pop;
  logic               ing_seq_valid;
  group_t             ing_seq_group;
  logic   [Lanes-1:0] ing_seq_lane_valid;
  piece_t [Lanes-1:0] ing_seq_piece;
  logic               start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  sj_repack #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_ing_seg_valid (ctx_ing_seg_valid),
      .ing_ctx_seg_ready (ing_ctx_seg_ready),
      .ctx_ing_seg       (ctx_ing_seg),
      .cbuf_rpk_count    (cbuf_rpk_count),
      .cbuf_rpk_data     (cbuf_rpk_data),
      .cbuf_rpk_failed   (cbuf_rpk_failed),
      .rpk_cbuf_pop      (rpk_cbuf_pop),
      .ing_seq_valid     (ing_seq_valid),
      .seq_ing_ready     (seq_ing_ready),
      .ing_seq_group     (ing_seq_group),
      .ing_seq_lane_valid(ing_seq_lane_valid),
      .ing_seq_piece     (ing_seq_piece)
  );

  logic take;
  logic [SerialW-1:0] serial_q;

  assign take = ing_seq_valid && seq_ing_ready;

  // Window contract, assumed
  sj_window_contract #(
      .Assume(1'b1),
      .Lanes (Lanes)
  ) u_window_contract (
      .clk            (clk),
      .rst_n          (rst_n),
      .cbuf_rpk_count (cbuf_rpk_count),
      .cbuf_rpk_data  (cbuf_rpk_data),
      .cbuf_rpk_failed(cbuf_rpk_failed),
      .cbuf_rpk_last  (cbuf_rpk_last),
      .rpk_cbuf_pop   (rpk_cbuf_pop)
  );

  // Group contract, asserted
  logic [Lanes-1:0][PlaceW-1:0] piece_place;
  logic                         group_tracked;

  sj_group_contract #(
      .Assume(1'b0),
      .Lanes (Lanes),
      .NumCtx(NumCtx),
      .PlaceW(PlaceW)
  ) u_group_contract (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_seq_valid     (ing_seq_valid),
      .seq_ing_ready     (seq_ing_ready),
      .ing_seq_group     (ing_seq_group),
      .ing_seq_lane_valid(ing_seq_lane_valid),
      .ing_seq_piece     (ing_seq_piece),
      .piece_place       (piece_place),
      .group_tracked     (group_tracked)
  );

  // Window beats by their place in the window stream. A beat is new when it
  // shows for the first time, which the window contract makes the only time
  // its value can be chosen.
  logic [BeatIdxW-1:0] popped_q;
  logic [         1:0] kept_q;
  logic [         1:0] last_pop_q;
  logic [         1:0] fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q   <= '0;
      kept_q     <= '0;
      last_pop_q <= '0;
    end else begin
      popped_q   <= popped_q + BeatIdxW'(rpk_cbuf_pop);
      kept_q     <= cbuf_rpk_count - rpk_cbuf_pop;
      last_pop_q <= rpk_cbuf_pop;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_fresh
    assign fresh[i] = 2'(i) < cbuf_rpk_count && !(2'(i) < kept_q && 32'(i) + 32'(last_pop_q) < 2);
  end

  // Segments by the window bytes they cover and the stream place of their
  // first byte. A chunk starts on a beat of its own.
  typedef struct packed {
    seg_t               seg;
    logic [AddrW-1:0]   addr;
    logic [PlaceW-1:0]  place;
    logic [SerialW-1:0] serial;
  } seg_rec_t;

  logic                                seg_fire;
  seg_rec_t                            seg_now;
  logic     [BeatIdxW-1:0]             chunk_base_q;
  logic     [    PosW-1:0]             chunk_off_q;
  logic     [  NumCtx-1:0][PlaceW-1:0] ctx_bytes_q;
  logic     [  NumCtx-1:0][PlaceW-1:0] idle_bytes_q;
  logic     [  NumCtx-1:0][       3:0] carry_q;
  logic     [    PosW-1:0]             seg_sum;
  logic     [  IndexW-1:0]             seg_ctx;
  seg_rec_t [         1:0]             recent_q;
  logic     [         1:0]             recent_valid_q;

  assign seg_fire = ctx_ing_seg_valid && ing_ctx_seg_ready;
  assign seg_ctx = IndexW'(ctx_ing_seg.ctx);
  assign seg_sum = PosW'(ctx_ing_seg.open_bytes) + PosW'(ctx_ing_seg.seg_bytes);
  assign seg_now.seg = ctx_ing_seg;
  assign seg_now.addr = {chunk_base_q, ShiftW'(0)} + AddrW'(chunk_off_q);
  assign seg_now.place = ctx_ing_seg.idle ? idle_bytes_q[seg_ctx] : ctx_bytes_q[seg_ctx];
  assign seg_now.serial = serial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_base_q   <= '0;
      chunk_off_q    <= '0;
      ctx_bytes_q    <= '0;
      idle_bytes_q   <= '0;
      carry_q        <= '0;
      recent_valid_q <= '0;
    end else if (seg_fire) begin
      if (ctx_ing_seg.chunk_last) begin
        chunk_base_q <= chunk_base_q
            + BeatIdxW'((PosW'(chunk_off_q) + PosW'(ctx_ing_seg.seg_bytes) + PosW'(BeatBytes - 1)) >> ShiftW);
        chunk_off_q <= '0;
      end else begin
        chunk_off_q <= chunk_off_q + PosW'(ctx_ing_seg.seg_bytes);
      end
      if (ctx_ing_seg.idle) begin
        idle_bytes_q[seg_ctx] <= idle_bytes_q[seg_ctx] + PlaceW'(ctx_ing_seg.seg_bytes);
      end else begin
        ctx_bytes_q[seg_ctx] <= ctx_bytes_q[seg_ctx] + PlaceW'(ctx_ing_seg.seg_bytes);
        carry_q[seg_ctx] <= (ctx_ing_seg.chunk_last && !ctx_ing_seg.flush) ? seg_sum[3:0] : 4'd0;
      end
      recent_valid_q <= {recent_valid_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (seg_fire) begin
      recent_q <= {recent_q[0], seg_now};
    end
  end

  // Segments as the plan segment port promises them, in the rules that the
  // repacker relies on. These stand in for the planner's segment contract.
  logic              seg_wait_q;
  seg_t              seg_wait_value_q;
  logic              mid_q;
  logic [  CtxW-1:0] mid_ctx_q;
  logic [  PosW-1:0] mid_bytes_q;
  logic              pieces_seen_q;
  logic              last_piece_seen_q;
  logic              out_last_seen_q;
  logic              egress_seen_q;
  logic [NumCtx-1:0] held_open_q;
  logic [  PosW-1:0] plan_sum;
  logic [  PosW-1:0] plan_full;
  logic              plan_short;
  logic              plan_pieces;
  logic              plan_egress;
  logic [IndexW-1:0] plan_ctx;

  assign plan_ctx    = IndexW'(ctx_ing_seg.ctx);
  assign plan_sum    = PosW'(ctx_ing_seg.open_bytes) + PosW'(ctx_ing_seg.seg_bytes);
  assign plan_full   = plan_sum >> 4;
  assign plan_short  = ctx_ing_seg.flush && plan_sum[3:0] != '0;
  assign plan_pieces = plan_full != '0 || plan_short;
  assign plan_egress = plan_full + PosW'(plan_short) > PosW'(ctx_ing_seg.hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wait_q        <= 1'b0;
      mid_q             <= 1'b0;
      mid_ctx_q         <= '0;
      mid_bytes_q       <= '0;
      pieces_seen_q     <= 1'b0;
      last_piece_seen_q <= 1'b0;
      out_last_seen_q   <= 1'b0;
      egress_seen_q     <= 1'b0;
      held_open_q       <= '0;
    end else begin
      seg_wait_q <= ctx_ing_seg_valid && !ing_ctx_seg_ready;
      if (seg_fire) begin
        mid_q <= !ctx_ing_seg.chunk_last;
        mid_ctx_q <= ctx_ing_seg.ctx;
        mid_bytes_q <= ctx_ing_seg.chunk_last ? '0 : mid_bytes_q + PosW'(ctx_ing_seg.seg_bytes);
        pieces_seen_q <= !ctx_ing_seg.chunk_last && (pieces_seen_q || plan_pieces);
        last_piece_seen_q <= !ctx_ing_seg.chunk_last && (last_piece_seen_q || ctx_ing_seg.last_piece);
        out_last_seen_q <= !ctx_ing_seg.chunk_last && (out_last_seen_q || ctx_ing_seg.out_last);
        egress_seen_q <= !ctx_ing_seg.chunk_last && (egress_seen_q || plan_egress);
        if (ctx_ing_seg.tail) begin
          held_open_q[plan_ctx] <= 1'b0;
        end else if (ctx_ing_seg.hold) begin
          held_open_q[plan_ctx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    seg_wait_value_q <= ctx_ing_seg;
  end

  always_comb begin
    if (rst_n && seg_wait_q) begin
      assume (ctx_ing_seg_valid && ctx_ing_seg == seg_wait_value_q);
    end
    if (rst_n && ctx_ing_seg_valid) begin
      // Chunks and their bytes
      assume (32'(ctx_ing_seg.ctx) < NumCtx);
      assume (ctx_ing_seg.seg_bytes != '0);
      assume (ctx_ing_seg.chunk_first == !mid_q);
      assume (!mid_q || ctx_ing_seg.ctx == mid_ctx_q);
      assume (mid_bytes_q + PosW'(ctx_ing_seg.seg_bytes) <= PosW'(MaxChunk));

      // Open bytes and the carry
      assume (ctx_ing_seg.chunk_first || ctx_ing_seg.open_bytes == '0);
      assume (!ctx_ing_seg.chunk_first || ctx_ing_seg.open_bytes == (ctx_ing_seg.idle ? 4'd0 : carry_q[plan_ctx]));
      assume (ctx_ing_seg.chunk_last || ctx_ing_seg.flush || plan_sum[3:0] == '0);
      assume (plan_pieces || (ctx_ing_seg.chunk_last && !ctx_ing_seg.flush));

      // Idle chunks are one flushed segment
      if (ctx_ing_seg.idle) begin
        assume (ctx_ing_seg.chunk_first && ctx_ing_seg.chunk_last && ctx_ing_seg.flush);
        assume (!ctx_ing_seg.hold && !ctx_ing_seg.tail);
      end

      // A held block meets its tail, which comes next in its context
      assume (!ctx_ing_seg.hold || (plan_full != '0 && !ctx_ing_seg.idle));
      assume (!ctx_ing_seg.hold || ctx_ing_seg.tail || (ctx_ing_seg.chunk_last && !ctx_ing_seg.flush));
      if (ctx_ing_seg.tail) begin
        assume (plan_short && !ctx_ing_seg.idle);
        assume (held_open_q[plan_ctx] ? (plan_full == '0 && !ctx_ing_seg.hold) : ctx_ing_seg.hold);
      end
      assume (!held_open_q[plan_ctx] || ctx_ing_seg.idle || ctx_ing_seg.tail);

      // Last piece and last egress piece of the chunk
      assume (!last_piece_seen_q || (!ctx_ing_seg.last_piece && !plan_pieces));
      assume (!ctx_ing_seg.last_piece || plan_pieces || (ctx_ing_seg.chunk_last && !pieces_seen_q));
      assume (!ctx_ing_seg.chunk_last || last_piece_seen_q || ctx_ing_seg.last_piece);
      assume (!out_last_seen_q || (!ctx_ing_seg.out_last && !plan_egress));
      assume (!ctx_ing_seg.out_last || plan_egress);
      assume (!ctx_ing_seg.chunk_last
              || ((out_last_seen_q || ctx_ing_seg.out_last) == (egress_seen_q || plan_egress)));
    end
  end

  // Segments in the order their pieces leave. The head is the segment of
  // the next piece, and out_piece_q counts its pieces already taken.
  logic [PosW-1:0] order_pieces_q[OrderDepth];
  logic [SerialW-1:0] order_serial_q[OrderDepth];
  logic [$clog2(OrderDepth+1)-1:0] order_count_q;
  logic [PosW-1:0] out_piece_q;
  logic [PosW-1:0] now_pieces;
  logic order_push;
  logic order_pop;
  logic [PosW-1:0] taken_pieces;
  logic order_overflow;

  assign now_pieces = (seg_sum >> 4) + PosW'(ctx_ing_seg.flush && seg_sum[3:0] != '0);
  assign order_push = seg_fire && now_pieces != '0;

  always_comb begin
    taken_pieces = '0;
    for (int l = 0; l < Lanes; l++) begin
      taken_pieces = taken_pieces + PosW'(take && ing_seq_lane_valid[l]);
    end
  end

  assign order_pop = take && order_count_q != '0 && out_piece_q + taken_pieces >= order_pieces_q[0];
  assign order_overflow = order_push && !order_pop && 32'(order_count_q) == OrderDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_q      <= '0;
      order_count_q <= '0;
      out_piece_q   <= '0;
    end else begin
      if (seg_fire) begin
        serial_q <= serial_q + 1'b1;
      end
      order_count_q <= order_count_q + ($clog2(
          OrderDepth + 1
      ))'(order_push) - ($clog2(
          OrderDepth + 1
      ))'(order_pop);
      if (order_pop) begin
        out_piece_q <= '0;
      end else if (take) begin
        out_piece_q <= out_piece_q + taken_pieces;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < OrderDepth; i++) begin
      if (order_push && 32'(order_count_q) - 32'(order_pop) == i) begin
        order_pieces_q[i] <= now_pieces;
        order_serial_q[i] <= serial_q;
      end else if (order_pop) begin
        order_pieces_q[i] <= (i + 1 < OrderDepth) ? order_pieces_q[(i+1)%OrderDepth] : '0;
        order_serial_q[i] <= (i + 1 < OrderDepth) ? order_serial_q[(i+1)%OrderDepth] : '0;
      end
    end
  end

  // The tracked byte. Its emitting segment is the one that covers it, or for
  // a carried byte the next chunk's first segment of its context.
  logic                  tracking_q;
  logic     [ AddrW-1:0] track_addr_q;
  logic     [       7:0] track_value_q;
  logic                  track_failed_q;
  logic                  placed_q;
  logic                  carried_q;
  logic                  known_q;
  logic                  emitted_q;
  logic     [IndexW-1:0] track_ctx_q;
  logic                  track_idle_q;
  logic     [PlaceW-1:0] track_place_q;
  logic     [       3:0] carry_pos_q;
  seg_rec_t              emit_q;
  logic     [  PosW-1:0] emit_pos_q;

  logic                  pick_now;
  logic     [ AddrW-1:0] pick_addr;
  logic     [ AddrW-1:0] track_addr;

  assign pick_now   = pick && !tracking_q && fresh[pick_entry];
  assign pick_addr  = {popped_q + BeatIdxW'(pick_entry), pick_byte};
  assign track_addr = pick_now ? pick_addr : track_addr_q;

  // Step through the candidate segments, oldest first
  seg_rec_t [       2:0] cand;
  logic     [       2:0] cand_valid;
  logic                  placed_n;
  logic                  carried_n;
  logic                  known_n;
  logic     [IndexW-1:0] track_ctx_n;
  logic                  track_idle_n;
  logic     [PlaceW-1:0] track_place_n;
  logic     [       3:0] carry_pos_n;
  seg_rec_t              emit_n;
  logic     [  PosW-1:0] emit_pos_n;

  assign cand = {seg_now, recent_q[0], recent_q[1]};
  assign cand_valid = {seg_fire, pick_now && recent_valid_q[0], pick_now && recent_valid_q[1]};

  always_comb begin
    logic [AddrW-1:0] offset;
    logic [ PosW-1:0] pos;
    logic [ PosW-1:0] sum;
    placed_n      = placed_q;
    carried_n     = carried_q;
    known_n       = known_q;
    track_ctx_n   = track_ctx_q;
    track_idle_n  = track_idle_q;
    track_place_n = track_place_q;
    carry_pos_n   = carry_pos_q;
    emit_n        = emit_q;
    emit_pos_n    = emit_pos_q;
    for (int k = 0; k < 3; k++) begin
      pos    = '0;
      offset = track_addr - cand[k].addr;
      sum = PosW'(cand[k].seg.open_bytes) + PosW'(cand[k].seg.seg_bytes);
      if ((tracking_q || pick_now) && cand_valid[k]) begin
        if (!placed_n && offset < AddrW'(cand[k].seg.seg_bytes)) begin
          pos           = PosW'(cand[k].seg.open_bytes) + PosW'(offset);
          placed_n      = 1'b1;
          track_ctx_n   = IndexW'(cand[k].seg.ctx);
          track_idle_n  = cand[k].seg.idle;
          track_place_n = cand[k].place + PlaceW'(offset);
          if (!cand[k].seg.flush && pos >= {sum[PosW-1:4], 4'b0000}) begin
            carried_n   = 1'b1;
            carry_pos_n = pos[3:0];
          end else begin
            known_n    = 1'b1;
            emit_n     = cand[k];
            emit_pos_n = pos;
          end
        end else if (carried_n && !known_n && IndexW'(cand[k].seg.ctx) == track_ctx_n
                     && cand[k].seg.chunk_first && !cand[k].seg.idle) begin
          // A chunk too short to complete the piece carries the byte on again
          if (cand[k].seg.flush || sum >= PosW'(16)) begin
            known_n    = 1'b1;
            emit_n     = cand[k];
            emit_pos_n = PosW'(carry_pos_n);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      placed_q   <= 1'b0;
      carried_q  <= 1'b0;
      known_q    <= 1'b0;
    end else begin
      if (pick_now) begin
        tracking_q <= 1'b1;
      end
      placed_q  <= placed_n;
      carried_q <= carried_n;
      known_q   <= known_n;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_now) begin
      track_addr_q   <= pick_addr;
      track_value_q  <= pick_value;
      track_failed_q <= cbuf_rpk_failed[pick_entry];
    end
    track_ctx_q   <= track_ctx_n;
    track_idle_q  <= track_idle_n;
    track_place_q <= track_place_n;
    carry_pos_q   <= carry_pos_n;
    emit_q        <= emit_n;
    emit_pos_q    <= emit_pos_n;
  end

  // Every window byte is zero but the tracked one
  always_comb begin
    if (rst_n) begin
      assume (pick_value != '0);
      for (int i = 0; i < 2; i++) begin
        if (fresh[i]) begin
          assume (cbuf_rpk_data[i] == ((pick_now && pick_entry == 1'(i)) ?
                                       BeatW'(pick_value) << {pick_byte, 3'b000} : '0));
        end
      end
    end
  end

  // What the tracked byte's piece must look like, from its emitting segment
  logic   [PosW-1:0] emit_sum;
  logic   [PosW-1:0] emit_full;
  logic              emit_short;
  logic   [PosW-1:0] emit_pieces;
  logic   [PosW-1:0] piece_index;
  logic              is_short;
  logic   [PosW-1:0] group_index;
  logic   [PosW-1:0] last_group;
  piece_t            piece_flags;
  logic              first_group;

  assign emit_sum    = PosW'(emit_q.seg.open_bytes) + PosW'(emit_q.seg.seg_bytes);
  assign emit_full   = emit_sum >> 4;
  assign emit_short  = emit_q.seg.flush && emit_sum[3:0] != '0;
  assign emit_pieces = emit_full + PosW'(emit_short);
  assign piece_index = emit_pos_q >> 4;
  assign is_short    = piece_index == emit_full;
  assign group_index = piece_index >> LaneShift;
  assign last_group  = (emit_pieces - 1'b1) >> LaneShift;
  assign first_group = group_index == '0;

  always_comb begin
    piece_flags       = '0;
    piece_flags.bytes = is_short ? PieceBytesW'(emit_sum[3:0]) : PieceBytesW'(16);
    piece_flags.hold  = emit_q.seg.hold && piece_index == emit_full - 1'b1;
    piece_flags.tail  = emit_q.seg.tail && is_short;
    if (emit_q.seg.tail) begin
      piece_flags.out_last = emit_q.seg.out_last && is_short;
    end else if (emit_q.seg.hold) begin
      piece_flags.out_last = emit_q.seg.out_last && piece_index + PosW'(2) == emit_full;
    end else begin
      piece_flags.out_last = emit_q.seg.out_last && piece_index + 1'b1 == emit_pieces;
    end
  end

  // Check every byte of every group that leaves
  logic stray;
  logic seen;
  logic value_ok;
  logic piece_ok;
  logic group_ok;
  logic place_ok;
  logic order_ok;
  logic twice;
  logic early;


  always_comb begin
    logic       match;
    logic       here;
    logic [7:0] data_byte;
    stray    = 1'b0;
    seen     = 1'b0;
    value_ok = 1'b1;
    piece_ok = 1'b1;
    group_ok = 1'b1;
    place_ok = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      match = ing_seq_lane_valid[l] && known_q && order_count_q != '0
          && order_serial_q[0] == emit_q.serial && out_piece_q + PosW'(l) == piece_index;
      for (int j = 0; j < 16; j++) begin
        data_byte = ing_seq_piece[l].data[8*j+:8];
        here = match && emit_pos_q[3:0] == 4'(j);
        if (ing_seq_lane_valid[l] && data_byte != '0 && !here) begin
          stray = 1'b1;
        end
      end
      if (match) begin
        seen = 1'b1;
        value_ok = ing_seq_piece[l].data[8*emit_pos_q[3:0]+:8] == track_value_q;
        piece_ok = ing_seq_piece[l].bytes == piece_flags.bytes
            && ing_seq_piece[l].hold == piece_flags.hold
            && ing_seq_piece[l].tail == piece_flags.tail
            && ing_seq_piece[l].out_last == piece_flags.out_last
            && (!track_failed_q || ing_seq_piece[l].fail);
        group_ok = ing_seq_group.ctx == emit_q.seg.ctx
            && ing_seq_group.unit == emit_q.seg.unit
            && ing_seq_group.fail == emit_q.seg.fail
            && ing_seq_group.idle == emit_q.seg.idle
            && ing_seq_group.chunk_first == (emit_q.seg.chunk_first && first_group)
            && ing_seq_group.unit_begin == (emit_q.seg.unit_begin && first_group)
            && ing_seq_group.tq_pop == (emit_q.seg.tq_pop && first_group)
            && ing_seq_group.chunk_last == (emit_q.seg.last_piece && group_index == last_group);
        place_ok = IndexW'(ing_seq_group.ctx) == track_ctx_q
            && piece_place[l] + PlaceW'(emit_pos_q[3:0]) == track_place_q;
      end
    end
  end

  assign twice = take && seen && emitted_q;
  assign order_ok = order_count_q != '0 && out_piece_q + taken_pieces <= order_pieces_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_q <= 1'b0;
    end else if (take && seen) begin
      emitted_q <= 1'b1;
    end
  end

  // Carry bookkeeping against the plan's open bytes
  logic open_wrong;

  assign open_wrong = seg_fire && ctx_ing_seg.chunk_first && !ctx_ing_seg.idle
      && ctx_ing_seg.open_bytes != carry_q[seg_ctx];

  always_comb begin
    if (rst_n) begin
      pop_within_window : assert (rpk_cbuf_pop <= cbuf_rpk_count && rpk_cbuf_pop != 2'd3);
      open_bytes_are_carried : assert (!open_wrong);
      no_stray_byte : assert (!take || !stray);
      byte_value : assert (!take || value_ok);
      byte_piece : assert (!take || !seen || piece_ok);
      byte_group : assert (!take || !seen || group_ok);
      byte_once : assert (!twice);
      byte_place : assert (!take || !seen || place_ok);
      pieces_in_segment_order : assert (!take || order_ok);
      order_depth : assert (!order_overflow);
    end
  end

  // Reachability
  logic other_chunk_q;
  logic hold_in_chunk_q;
  logic hold_taken;

  always_comb begin
    hold_taken = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      hold_taken = hold_taken || (ing_seq_lane_valid[l] && ing_seq_piece[l].hold);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_chunk_q   <= 1'b0;
      hold_in_chunk_q <= 1'b0;
    end else begin
      if (carried_q && !known_q && seg_fire && IndexW'(ctx_ing_seg.ctx) != track_ctx_q) begin
        other_chunk_q <= 1'b1;
      end
      if (take) begin
        hold_in_chunk_q <= !ing_seq_group.chunk_last && (hold_in_chunk_q || hold_taken);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      carried_after_other_chunk :
      cover (take && seen && carried_q && other_chunk_q && ing_seq_group.chunk_first);
      held_then_tail_in_chunk :
      cover (take && ing_seq_piece[0].tail && hold_in_chunk_q && !ing_seq_group.fail);
      tracked_byte_in_tail : cover (take && seen && piece_flags.tail);
    end
  end

endmodule
