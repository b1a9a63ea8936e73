// Formal harness for the repacker: segments under the plan segment contract,
// the window under its own contract, one tracked byte through to the groups
module sj_repack_fv
  import sj_pkg::*;
#(
    parameter  int Lanes      = 1,
    parameter  int NumCtx     = 4,
    parameter  bit Helpers    = 1'b0,
    parameter  bit ByteHelpers = 1'b1,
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
    localparam int LeftW      = ChunkBytesW + 1,
    localparam int MaxChunk   = 64,
    localparam int MaxIo      = 128,
    localparam int ChunkDepth = 2,
    localparam int ChunkCntW  = $clog2(ChunkDepth) + 1,
    localparam int PtrW       = $clog2(ChunkDepth),
    localparam int EgBytesW   = ChunkBytesW + 1,
    localparam int SerialW    = 3,
    localparam int OrderDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Chunk headers, plan records and segments
    input logic                    hdr_valid,
    input chunk_hdr_t              hdr,
    input logic                    rec_valid,
    input logic       [IndexW-1:0] rec_ctx,
    input logic                    rec_failed,
    input logic       [       5:0] rec_unit_bytes,
    input logic       [       1:0] rec_block,
    input logic       [       7:0] rec_bytes,
    input logic       [       7:0] rec_unit,
    input logic       [       2:0] rec_units,
    input logic       [       5:0] rec_end,
    input logic                    ctx_ing_seg_valid,
    input seg_t                    ctx_ing_seg,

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

  typedef struct packed {
    group_t group;
    logic   lane_valid;
    piece_t piece;
  } lane_group_t;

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
    logic               pieces_before;
    logic               last_before;
    logic               out_before;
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

  // Marks of the segments ahead in the chunk
  logic out_plan_q;
  logic last_plan_q;
  logic pieces_plan_q;

  assign seg_now.out_before = out_plan_q;
  assign seg_now.last_before = last_plan_q;
  assign seg_now.pieces_before = pieces_plan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_plan_q    <= 1'b0;
      last_plan_q   <= 1'b0;
      pieces_plan_q <= 1'b0;
    end else if (seg_fire) begin
      out_plan_q    <= !ctx_ing_seg.chunk_last && (out_plan_q || ctx_ing_seg.out_last);
      last_plan_q   <= !ctx_ing_seg.chunk_last && (last_plan_q || ctx_ing_seg.last_piece);
      pieces_plan_q <= !ctx_ing_seg.chunk_last && (pieces_plan_q || seg_sum >= PosW'(16) || (ctx_ing_seg.flush && seg_sum != '0));
    end
  end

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

  // Chunk headers and plan records under the rules of ingress and intake.
  // The segment contract then says which segments the planner sends.
  logic                       rec_fire;
  logic                       hdr_ready;
  plan_rec_t                  rec;
  logic                       tailed;
  logic      [UnitBytesW-1:0] unit_bytes;
  logic      [UnitBytesW-1:0] held_at;
  logic      [UnitBytesW-1:0] io_span;
  logic      [    NumCtx-1:0] io_open;
  logic                       chunk_begin;
  logic                       chunk_done;
  logic      [      CtxW-1:0] chunk_ctx;
  logic      [  EgBytesW-1:0] chunk_eg_bytes;
  logic                       chunk_io_end;
  logic      [ ChunkCntW-1:0] chunks_open;

  assign hdr_ready = 1'b1;
  assign rec_fire  = rec_valid && !io_open[rec_ctx];
  assign unit_bytes = UnitBytesW'(rec_unit_bytes);
  assign tailed = unit_bytes[3:0] != '0;
  assign held_at = {unit_bytes[UnitBytesW-1:4], 4'b0000};
  assign io_span = UnitBytesW'({rec_block, 4'b0000}) + UnitBytesW'(rec_bytes);

  always_comb begin
    rec            = '0;
    rec.failed     = rec_failed;
    rec.unit_bytes = unit_bytes;
    rec.unit       = UnitW'(rec_unit);
    rec.block      = BlockIdxW'(rec_block);
    rec.io_left    = IoBytesW'(rec_bytes);
    rec.unit_left  = unit_bytes - UnitBytesW'({rec_block, 4'b0000});
    rec.io_first   = 1'b1;
    rec.steal      = tailed && !rec_failed;
  end

  always_comb begin
    if (hdr_valid) begin
      assume (32'(hdr.ctx) < NumCtx);
      assume (hdr.bad ? hdr.bytes == ChunkBytesW'(BeatBytes) :
                        hdr.bytes != '0 && hdr.bytes <= ChunkBytesW'(MaxChunk));
    end

    // Intake refuses a layout that splits a stealing pair or ends off a
    // block, so a record that has not failed ends on a block boundary before
    // its last unit's held block, or at the unit's end
    if (rec_valid) begin
      assume (unit_bytes >= UnitBytesW'(16) && unit_bytes <= UnitBytesW'(48));
      assume (rec_bytes != '0 && 32'(rec_bytes) <= MaxIo);
      if (!rec_failed) begin
        assume (UnitBytesW'({rec_block, 4'b0000}) + UnitBytesW'(16) <= unit_bytes);
        assume (io_span == (rec_units[0] ? unit_bytes : '0) +
                           (rec_units[1] ? unit_bytes << 1 : '0) +
                           (rec_units[2] ? unit_bytes << 2 : '0) +
                           UnitBytesW'(rec_end));
        assume (rec_end != '0 && UnitBytesW'(rec_end) <= unit_bytes);
        if (tailed) begin
          assume (UnitBytesW'(rec_end) == unit_bytes ||
                  (rec_end[3:0] == '0 && UnitBytesW'(rec_end) < held_at));
        end else begin
          assume (rec_end[3:0] == '0);
        end
      end
    end
  end

  // Where each context's I/O ends, for the induction helpers
  logic [NumCtx-1:0][5:0] io_end_bytes_q;
  logic [NumCtx-1:0][8:0] io_end_unit_q;

  always_ff @(posedge clk) begin
    if (rec_fire) begin
      io_end_bytes_q[rec_ctx] <= rec_end;
      io_end_unit_q[rec_ctx]  <= 9'(rec_unit) + 9'(rec_units);
    end
  end

  // Segment contract, assumed
  sj_seg_contract #(
      .Assume    (1'b1),
      .NumCtx    (NumCtx),
      .ChunkDepth(ChunkDepth)
  ) u_seg_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid     (hdr_valid),
      .hdr_ready     (hdr_ready),
      .hdr           (hdr),
      .start_valid   (rec_fire),
      .start_ready   (1'b1),
      .start_ctx     (CtxW'(rec_ctx)),
      .start_rec     (rec),
      .seg_valid     (ctx_ing_seg_valid),
      .seg_ready     (ing_ctx_seg_ready),
      .seg           (ctx_ing_seg),
      .chunk_begin   (chunk_begin),
      .chunk_done    (chunk_done),
      .chunk_ctx     (chunk_ctx),
      .chunk_eg_bytes(chunk_eg_bytes),
      .chunk_io_end  (chunk_io_end),
      .chunk_hdr_late(),
      .chunks_open   (chunks_open),
      .io_open       (io_open)
  );

  // Segments in the order their pieces leave. The head is the segment of
  // the next piece, and out_piece_q counts its pieces already taken.
  logic [PosW-1:0] order_pieces_q[OrderDepth];
  logic [SerialW-1:0] order_serial_q[OrderDepth];
  seg_t order_seg_q[OrderDepth];
  logic order_out_before_q[OrderDepth];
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
      if (order_push) begin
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
        order_seg_q[i]    <= ctx_ing_seg;
        order_out_before_q[i] <= out_plan_q;
      end else if (order_pop) begin
        order_pieces_q[i] <= (i + 1 < OrderDepth) ? order_pieces_q[(i+1)%OrderDepth] : '0;
        order_serial_q[i] <= (i + 1 < OrderDepth) ? order_serial_q[(i+1)%OrderDepth] : '0;
        order_seg_q[i]    <= (i + 1 < OrderDepth) ? order_seg_q[(i+1)%OrderDepth] : '0;
        order_out_before_q[i] <= (i + 1 < OrderDepth) ? order_out_before_q[(i+1)%OrderDepth] : '0;
      end
    end
  end

  // Piece number index of a segment at one lane, without its data and fail bit
  function automatic lane_group_t expect_piece(seg_t seg, logic [PosW-1:0] index);
    logic [PosW-1:0] sum;
    logic [PosW-1:0] full;
    logic [PosW-1:0] pieces;
    logic            short_piece;
    lane_group_t     out;
    sum = PosW'(seg.open_bytes) + PosW'(seg.seg_bytes);
    full = sum >> 4;
    short_piece = seg.flush && sum[3:0] != '0;
    pieces = full + PosW'(short_piece);
    out = '0;
    out.group.ctx = seg.ctx;
    out.group.chunk_first = seg.chunk_first && index == '0;
    out.group.chunk_last = seg.last_piece && index + 1'b1 == pieces;
    out.group.unit_begin = seg.unit_begin && index == '0;
    out.group.tq_pop = seg.tq_pop && index == '0;
    out.group.unit = seg.unit;
    out.group.fail = seg.fail;
    out.group.idle = seg.idle;
    out.lane_valid = 1'b1;
    out.piece.bytes = (index == full) ? PieceBytesW'(sum[3:0]) : PieceBytesW'(16);
    out.piece.hold = seg.hold && index + 1'b1 == full;
    out.piece.tail = seg.tail && index == full;
    if (seg.tail) begin
      out.piece.out_last = seg.out_last && index == full;
    end else if (seg.hold) begin
      out.piece.out_last = seg.out_last && index + PosW'(2) == full;
    end else begin
      out.piece.out_last = seg.out_last && index + 1'b1 == pieces;
    end
    return out;
  endfunction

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

  // Induction helpers, for the prove and induct tasks. They tie the
  // repacker's segment state and window position to the harness's segment
  // records, and those records to the segment contract's places.
  if (Helpers) begin : g_helpers
    seg_rec_t             cur;
    logic     [ PosW-1:0] cur_total;
    logic     [AddrW-1:0] cur_at;
    logic     [AddrW-1:0] last_end;
    logic     [AddrW-1:0] prev_end;
    logic                 last_done;

    // An I/O ends on a block, and a stealing one at a unit end or before the
    // held block of its last unit
    logic [NumCtx-1:0] end_ok;

    always_comb begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [UnitBytesW-1:0] unit_size;
        logic [UnitBytesW-1:0] offset;
        logic [UnitBytesW-1:0] end_bytes;
        logic [8:0]            units_left;
        unit_size = u_seg_contract.place_q[c].unit_bytes;
        offset = unit_size - u_seg_contract.place_q[c].unit_left;
        end_bytes = UnitBytesW'(io_end_bytes_q[c]);
        units_left = io_end_unit_q[c] - u_seg_contract.place_q[c].unit[8:0];
        end_ok[c] = end_bytes != '0 && end_bytes <= unit_size
            && (u_seg_contract.place_q[c].steal ?
                unit_size[3:0] != '0 && (end_bytes == unit_size || (end_bytes[3:0] == '0 && end_bytes < {unit_size[UnitBytesW-1:4], 4'b0000}))
                : end_bytes[3:0] == '0)
            && u_seg_contract.place_q[c].unit_left != '0 && u_seg_contract.place_q[c].unit_left <= unit_size;
        if (units_left == '0) begin
          end_ok[c] = end_ok[c] && offset < end_bytes
              && IoBytesW'(u_seg_contract.place_q[c].left) == IoBytesW'(end_bytes - offset);
        end else begin
          end_ok[c] = end_ok[c] && units_left <= 9'd7
              && u_seg_contract.place_q[c].left == IoBytesW'(u_seg_contract.place_q[c].unit_left)
                 + IoBytesW'(units_left - 1'b1) * IoBytesW'(unit_size) + IoBytesW'(end_bytes);
        end
      end
    end

    logic [1:0][3:0] carry_after;
    logic [1:0][PosW-1:0] rec_pieces;
    logic [1:0][PosW-1:0] rec_full;
    logic [1:0]           rec_short;
    logic [1:0][PosW-1:0] rec_sum;

    for (genvar k = 0; k < 2; k++) begin : g_carry_after
      logic [PosW-1:0] sum;
      assign sum = PosW'(recent_q[k].seg.open_bytes) + PosW'(recent_q[k].seg.seg_bytes);
      assign carry_after[k] = (recent_q[k].seg.chunk_last && !recent_q[k].seg.flush) ? sum[3:0] : 4'd0;
      assign rec_sum[k] = sum;
      assign rec_full[k] = sum >> 4;
      assign rec_short[k] = recent_q[k].seg.flush && sum[3:0] != '0;
      assign rec_pieces[k] = rec_full[k] + PosW'(rec_short[k]);
    end

    assign cur = dut.next_valid_q ? recent_q[1] : recent_q[0];
    assign cur_total = PosW'(cur.seg.seg_bytes) + (cur.seg.chunk_first ? PosW'(cur.seg.open_bytes) : '0);
    assign cur_at = {popped_q, dut.shift_q};
    assign last_end = recent_q[0].addr + AddrW'(recent_q[0].seg.seg_bytes);
    assign prev_end = recent_q[1].addr + AddrW'(recent_q[1].seg.seg_bytes);
    assign last_done = !recent_valid_q[0] || recent_q[0].seg.chunk_last;

    always_comb begin
      if (rst_n) begin
        // Window copies
        assert (kept_q == u_window_contract.kept_q);
        assert (last_pop_q == u_window_contract.pop_q);

        // Where the next segment goes
        if (last_done) begin
          assert (chunk_off_q == '0);
          assert (recent_valid_q[0] == '0 || {chunk_base_q, ShiftW'(0)}
                  == ((last_end + AddrW'(BeatBytes - 1)) & ~AddrW'(BeatBytes - 1)));
        end else begin
          assert ({chunk_base_q, ShiftW'(0)} + AddrW'(chunk_off_q) == last_end);
        end
        assert (!recent_valid_q[1] || recent_valid_q[0]);

        // Segments in the window stream, chunks from a beat of their own
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k] && recent_q[k].seg.chunk_first) begin
            assert (ShiftW'(recent_q[k].addr) == '0);
          end
        end
        if (recent_valid_q[1]) begin
          if (recent_q[1].seg.chunk_last) begin
            assert (recent_q[0].seg.chunk_first && recent_q[0].addr
                    == ((prev_end + AddrW'(BeatBytes - 1)) & ~AddrW'(BeatBytes - 1)));
          end else begin
            assert (!recent_q[0].seg.chunk_first && recent_q[0].addr == prev_end
                    && recent_q[0].seg.ctx == recent_q[1].seg.ctx && recent_q[0].seg.idle == recent_q[1].seg.idle);
          end
        end

        // Stealing marks of a segment against its pieces
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k]) begin
            assert (!recent_q[k].seg.hold || rec_full[k] != '0);
            assert (recent_q[k].seg.chunk_last || recent_q[k].seg.flush || rec_sum[k][3:0] == '0);
            assert (recent_q[k].seg.chunk_last || !recent_q[k].seg.flush || recent_q[k].seg.tail);
            assert (recent_q[k].seg.chunk_last || rec_pieces[k] != '0);
            assert (!(recent_q[k].out_before && recent_q[k].seg.last_piece) || rec_pieces[k] != '0);
            assert (!recent_q[k].seg.tail || (recent_q[k].seg.flush && rec_short[k]));
            assert (!(recent_q[k].seg.hold && recent_q[k].seg.flush) || recent_q[k].seg.tail);
            assert (!recent_q[k].seg.tail || rec_full[k] == '0 || recent_q[k].seg.hold);
            assert (!recent_q[k].seg.out_last || rec_pieces[k] > PosW'(recent_q[k].seg.hold));
          end
        end
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k] && recent_q[k].seg.chunk_first && recent_q[k].seg.chunk_last) begin
            assert (recent_q[k].seg.out_last == (rec_pieces[k] > PosW'(recent_q[k].seg.hold)));
            assert (recent_q[k].seg.last_piece);
          end
        end
        if (recent_valid_q[1] && recent_q[1].seg.chunk_first && !recent_q[1].seg.chunk_last
            && recent_q[0].seg.chunk_last) begin
          assert ((recent_q[1].seg.out_last || recent_q[0].seg.out_last)
                  == (rec_pieces[1] > PosW'(recent_q[1].seg.hold) || rec_pieces[0] > PosW'(recent_q[0].seg.hold)));
          assert (recent_q[1].seg.last_piece || recent_q[0].seg.last_piece);
        end
        if (recent_valid_q[1] && !recent_q[1].seg.chunk_last && recent_q[1].seg.out_last) begin
          assert (rec_pieces[0] == '0 || (recent_q[0].seg.hold && rec_pieces[0] == PosW'(1)));
        end

        // Marks ahead in the chunk
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k]) begin
            assert (!recent_q[k].seg.chunk_first
                    || (!recent_q[k].out_before && !recent_q[k].last_before && !recent_q[k].pieces_before));
            assert (!recent_q[k].seg.chunk_last || recent_q[k].last_before || recent_q[k].seg.last_piece);
            assert (!recent_q[k].last_before || (!recent_q[k].seg.last_piece && rec_pieces[k] == '0));
            assert (!recent_q[k].seg.last_piece || rec_pieces[k] != '0
                    || (recent_q[k].seg.chunk_last && !recent_q[k].pieces_before));
            assert (!recent_q[k].out_before || recent_q[k].pieces_before);
            assert (recent_q[k].seg.chunk_first || recent_q[k].pieces_before);
            assert (!recent_q[k].out_before || (!recent_q[k].seg.out_last
                    && rec_pieces[k] <= PosW'(recent_q[k].seg.hold)));
          end
        end
        if (recent_valid_q[1] && !recent_q[1].seg.chunk_last) begin
          assert (recent_q[0].out_before == (recent_q[1].out_before || recent_q[1].seg.out_last));
          assert (recent_q[0].last_before == (recent_q[1].last_before || recent_q[1].seg.last_piece));
          assert (recent_q[0].pieces_before == (recent_q[1].pieces_before || rec_pieces[1] != '0));
        end
        assert (out_plan_q == (u_seg_contract.mid_q && u_seg_contract.out_last_seen_q));
        assert (last_plan_q == (u_seg_contract.mid_q && u_seg_contract.last_piece_seen_q));
        assert (pieces_plan_q == (u_seg_contract.mid_q && u_seg_contract.pieces_seen_q));
        if (u_seg_contract.mid_q) begin
          assert (u_seg_contract.out_last_seen_q == (recent_q[0].out_before || recent_q[0].seg.out_last));
          assert (u_seg_contract.last_piece_seen_q == (recent_q[0].last_before || recent_q[0].seg.last_piece));
          assert (u_seg_contract.pieces_seen_q == (recent_q[0].pieces_before || rec_pieces[0] != '0));
        end

        // A chunk's pieces end with its last_piece segment
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k] && recent_q[k].seg.chunk_last && !recent_q[k].seg.last_piece) begin
            assert (rec_pieces[k] == '0);
          end
        end
        if (recent_valid_q[1] && !recent_q[1].seg.chunk_last) begin
          assert (!recent_q[1].seg.last_piece || (!recent_q[0].seg.last_piece && rec_pieces[0] == '0));
          assert (rec_pieces[1] == '0 || !recent_q[0].seg.last_piece || rec_pieces[0] != '0);
          assert (!recent_q[1].seg.out_last || !recent_q[0].seg.out_last);
        end
        if (!u_seg_contract.mid_q) begin
          assert (!u_seg_contract.last_piece_seen_q && !u_seg_contract.out_last_seen_q
                  && !u_seg_contract.pieces_seen_q && !u_seg_contract.egress_seen_q
                  && u_seg_contract.eg_sum_q == '0);
        end else begin
          assert (!recent_q[0].seg.last_piece || u_seg_contract.last_piece_seen_q);
          assert (!recent_q[0].seg.out_last || u_seg_contract.out_last_seen_q);
          assert (rec_pieces[0] == '0 || u_seg_contract.pieces_seen_q);
          assert (rec_pieces[0] <= PosW'(recent_q[0].seg.hold) || u_seg_contract.egress_seen_q);
          assert (!recent_q[0].out_before || u_seg_contract.egress_seen_q);
          assert (!u_seg_contract.last_piece_seen_q || recent_q[0].seg.last_piece || rec_pieces[0] == '0);
        end

        // Carry after the newest segments of their contexts
        if (recent_valid_q[0] && !recent_q[0].seg.idle) begin
          assert (carry_q[IndexW'(recent_q[0].seg.ctx)] == carry_after[0]);
        end
        if (recent_valid_q[1] && !recent_q[1].seg.idle
            && !(recent_valid_q[0] && !recent_q[0].seg.idle && recent_q[0].seg.ctx == recent_q[1].seg.ctx)) begin
          assert (carry_q[IndexW'(recent_q[1].seg.ctx)] == carry_after[1]);
        end
        if (recent_valid_q[1] && !recent_q[1].seg.idle && !recent_q[0].seg.idle
            && recent_q[0].seg.ctx == recent_q[1].seg.ctx && recent_q[0].seg.chunk_first) begin
          assert (recent_q[0].seg.open_bytes == carry_after[1]);
        end
        for (int k = 0; k < 2; k++) begin
          if (recent_valid_q[k]) begin
            assert (32'(recent_q[k].seg.ctx) < NumCtx);
            assert (recent_q[k].seg.seg_bytes != '0 && recent_q[k].seg.seg_bytes <= ChunkBytesW'(MaxChunk));
            assert (recent_q[k].seg.chunk_first || recent_q[k].seg.open_bytes == '0);
            assert (!recent_q[k].seg.idle || (recent_q[k].seg.chunk_first && recent_q[k].seg.chunk_last
                    && recent_q[k].seg.flush && recent_q[k].seg.open_bytes == '0
                    && !recent_q[k].seg.hold && !recent_q[k].seg.tail));
          end
        end
        assert (u_seg_contract.mid_q == !last_done);
        assert (32'(u_seg_contract.count_q) <= ChunkDepth);
        assert (PtrW'(u_seg_contract.wr_ptr_q - u_seg_contract.rd_ptr_q) == PtrW'(u_seg_contract.count_q));
        assert (!u_seg_contract.mid_q || u_seg_contract.count_q != '0);
        for (int i = 0; i < ChunkDepth; i++) begin
          if (PtrW'(i) - u_seg_contract.rd_ptr_q < PtrW'(u_seg_contract.count_q)
              || 32'(u_seg_contract.count_q) == ChunkDepth) begin
            assert (32'(u_seg_contract.chunk_q[i].ctx) < NumCtx);
            assert (u_seg_contract.chunk_q[i].bad ? u_seg_contract.chunk_q[i].bytes == ChunkBytesW'(BeatBytes)
                    : u_seg_contract.chunk_q[i].bytes != '0
                      && u_seg_contract.chunk_q[i].bytes <= ChunkBytesW'(MaxChunk));
          end
        end
        if (u_seg_contract.mid_q) begin
          assert (u_seg_contract.rem_q != '0 && u_seg_contract.rem_q < u_seg_contract.head.bytes);
          assert (!u_seg_contract.live_q || u_seg_contract.over_q
                  || IoBytesW'(u_seg_contract.rem_q)
                     <= u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].left);
          assert (u_seg_contract.head.ctx == recent_q[0].seg.ctx);
          assert (u_seg_contract.live_q == !recent_q[0].seg.idle);
          assert (!u_seg_contract.live_q
                  || u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].open_bytes == '0);
          if (u_seg_contract.live_q) begin
            assert (io_open[IndexW'(recent_q[0].seg.ctx)]);
            assert (!u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].fail_unknown);
            assert (u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].unit_left
                    == u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].unit_bytes);
          end
          if (u_seg_contract.live_q && !u_seg_contract.over_q) begin
            assert (u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].steal
                    || !u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].failed);
            assert (recent_q[0].seg.flush == u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].steal
                    && recent_q[0].seg.tail == u_seg_contract.place_q[IndexW'(recent_q[0].seg.ctx)].steal);
          end
          if (u_seg_contract.live_q && u_seg_contract.over_q) begin
            assert (recent_q[0].seg.flush && recent_q[0].seg.tail);
          end
        end

        // Open bytes of every context against the carry
        for (int c = 0; c < NumCtx; c++) begin
          if (io_open[c]) begin
            assert (u_seg_contract.place_q[c].unit_bytes >= UnitBytesW'(16)
                    && u_seg_contract.place_q[c].unit_bytes <= UnitBytesW'(48));
            if (!u_seg_contract.place_q[c].failed || u_seg_contract.place_q[c].fail_unknown
                || u_seg_contract.place_q[c].steal
                || (u_seg_contract.mid_q && u_seg_contract.live_q && !u_seg_contract.over_q
                    && !u_seg_contract.wrap_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c))) begin
              assert (u_seg_contract.place_q[c].unit_left <= u_seg_contract.place_q[c].unit_bytes);
              assert (4'(u_seg_contract.place_q[c].unit_bytes - u_seg_contract.place_q[c].unit_left)
                      == u_seg_contract.place_q[c].open_bytes);
            end
            assert (32'(u_seg_contract.place_q[c].left) <= MaxIo);
            assert (u_seg_contract.place_q[c].unit[UnitW-1:9] == '0
                    && u_seg_contract.place_q[c].unit[8:0] <= io_end_unit_q[c]);
            if ((u_seg_contract.place_q[c].steal || !u_seg_contract.place_q[c].failed)
                && !(u_seg_contract.mid_q && u_seg_contract.over_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c))) begin
              assert (end_ok[c]);
            end
            if (!u_seg_contract.place_q[c].steal && u_seg_contract.place_q[c].unit_bytes[3:0] != '0) begin
              assert (u_seg_contract.place_q[c].failed && !u_seg_contract.place_q[c].fail_unknown);
              assert (!(u_seg_contract.mid_q && u_seg_contract.live_q && !u_seg_contract.over_q
                        && IndexW'(recent_q[0].seg.ctx) == IndexW'(c)));
            end
          end
          if (!io_open[c]) begin
            assert (carry_q[c] == '0);
          end else if (!(u_seg_contract.mid_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c))) begin
            assert (u_seg_contract.place_q[c].open_bytes == carry_q[c]);
          end
        end

        // Segment in the repacker
        assert (!dut.next_valid_q || dut.p_valid_q);
        assert (!dut.next_valid_q || dut.next_q == recent_q[0].seg);
        if (dut.p_valid_q) begin
          assert (recent_valid_q[dut.next_valid_q]);
          assert (dut.seg_q.ctx == cur.seg.ctx && dut.seg_q.chunk_first == cur.seg.chunk_first
                  && dut.seg_q.chunk_last == cur.seg.chunk_last && dut.seg_q.flush == cur.seg.flush
                  && dut.seg_q.hold == cur.seg.hold && dut.seg_q.tail == cur.seg.tail
                  && dut.seg_q.out_last == cur.seg.out_last
                  && dut.seg_q.last_piece == cur.seg.last_piece
                  && dut.seg_q.unit_begin == cur.seg.unit_begin && dut.seg_q.tq_pop == cur.seg.tq_pop
                  && dut.seg_q.unit == cur.seg.unit && dut.seg_q.fail == cur.seg.fail
                  && dut.seg_q.idle == cur.seg.idle);
          assert (dut.no_record_q == cur.seg.idle);
          assert (dut.left_q != '0 && PosW'(dut.left_q) <= cur_total);
          if (dut.first_group_q) begin
            assert (PosW'(dut.left_q) == cur_total);
          end else begin
            assert (PosW'(dut.left_q) + PosW'(BeatBytes) <= cur_total);
            assert (ShiftW'(cur_total - PosW'(dut.left_q)) == '0);
          end
          if (dut.carry_front_q) begin
            assert (dut.first_group_q && cur.seg.chunk_first && !cur.seg.idle
                    && cur.seg.open_bytes != '0 && dut.open_q == cur.seg.open_bytes
                    && 32'(dut.shift_q) == BeatBytes - 32'(cur.seg.open_bytes)
                    && {popped_q, ShiftW'(0)} == cur.addr);
          end else begin
            assert (!(dut.first_group_q && cur.seg.chunk_first && cur.seg.open_bytes != '0));
            assert (cur_at == cur.addr + AddrW'(cur.seg.seg_bytes) - AddrW'(dut.left_q));
          end
        end else begin
          assert (!dut.carry_front_q);
          if (last_done) begin
            assert (popped_q == chunk_base_q);
          end else begin
            assert (cur_at == last_end);
          end
        end
      end
    end
  end

  // Helpers for the output at one lane: the pieces in flight against the
  // segment order, and the tracked byte in the output skid
  if (Helpers && Lanes == 1) begin : g_flow
    seg_rec_t            cur;
    logic     [PosW-1:0] cur_total;
    logic     [PosW-1:0] cur_pieces;
    logic     [PosW-1:0] cur_sent;
    logic     [PosW-1:0] next_total;
    logic     [PosW-1:0] next_pieces;
    logic     [PosW-1:0] queued;
    logic     [PosW-1:0] in_flight;
    logic     [     1:0] held_groups;
    logic                tracked_out;
    logic                found;
    logic     [PosW-1:0] track_slot;

    typedef struct packed {
      group_t             group;
      logic [Lanes-1:0]   lane_valid;
      piece_t [Lanes-1:0] piece;
    } out_t;

    out_t [1:0] held;
    logic [1:0] held_valid;

    // Segments in the order queue keep the rules of the segment contract
    logic [OrderDepth-1:0][PosW-1:0] queue_pieces;
    logic [OrderDepth-1:0]           queue_ok;

    always_comb begin
      for (int i = 0; i < OrderDepth; i++) begin
        logic [PosW-1:0] sum;
        logic [PosW-1:0] full;
        logic            short_piece;
        sum = PosW'(order_seg_q[i].open_bytes) + PosW'(order_seg_q[i].seg_bytes);
        full = sum >> 4;
        short_piece = order_seg_q[i].flush && sum[3:0] != '0;
        queue_pieces[i] = full + PosW'(short_piece);
        queue_ok[i] = (!order_seg_q[i].hold || full != '0)
            && (!order_seg_q[i].tail || short_piece)
            && (!order_seg_q[i].tail || full == '0 || order_seg_q[i].hold)
            && (!(order_seg_q[i].hold && order_seg_q[i].flush) || order_seg_q[i].tail)
            && (!order_seg_q[i].out_last || queue_pieces[i] > PosW'(order_seg_q[i].hold))
            && (!order_seg_q[i].idle || (order_seg_q[i].chunk_first && order_seg_q[i].chunk_last
                && order_seg_q[i].flush && order_seg_q[i].open_bytes == '0
                && !order_seg_q[i].hold && !order_seg_q[i].tail))
            && (order_seg_q[i].chunk_last || order_seg_q[i].flush || sum[3:0] == '0)
            && 32'(order_seg_q[i].ctx) < NumCtx
            && (order_seg_q[i].chunk_first || order_seg_q[i].open_bytes == '0)
            && (!order_seg_q[i].chunk_last || order_seg_q[i].last_piece || queue_pieces[i] == '0)
            && (order_seg_q[i].chunk_last || !order_seg_q[i].flush || order_seg_q[i].tail)
            && (order_seg_q[i].chunk_last || queue_pieces[i] != '0)
            && (!(order_out_before_q[i] && order_seg_q[i].last_piece) || queue_pieces[i] != '0)
            && (!order_out_before_q[i] || (!order_seg_q[i].out_last
                && queue_pieces[i] <= PosW'(order_seg_q[i].hold)));
      end
    end

    logic [PosW-1:0] head_out_index;

    always_comb begin
      logic [PosW-1:0] sum;
      logic [PosW-1:0] full;
      sum = PosW'(order_seg_q[0].open_bytes) + PosW'(order_seg_q[0].seg_bytes);
      full = sum >> 4;
      head_out_index = order_seg_q[0].tail ? full : order_seg_q[0].hold ? full - PosW'(2) : queue_pieces[0] - 1'b1;
    end

    // What each held group should be, from the segment order
    lane_group_t [1:0] slot_exp;

    assign slot_exp[0] = expect_piece(order_seg_q[0], out_piece_q);
    assign slot_exp[1] = (out_piece_q + 1'b1 < order_pieces_q[0]) ?
        expect_piece(order_seg_q[0], out_piece_q + 1'b1) : expect_piece(order_seg_q[1], '0);

    assign held[0] = dut.u_out.main_data_q;
    assign held[1] = dut.u_out.skid_data_q;
    assign held_valid = {dut.u_out.skid_valid_q, dut.u_out.main_valid_q};

    // Stream bytes of every context: taken, in the skid, still in the
    // repacker, or waiting in the carry record
    logic [NumCtx-1:0][PlaceW-1:0] held_bytes;
    logic [NumCtx-1:0][PlaceW-1:0] held_idle_bytes;
    logic [NumCtx-1:0][PlaceW-1:0] pend_bytes;
    logic [NumCtx-1:0][PlaceW-1:0] pend_idle_bytes;
    logic [       1:0][PlaceW-1:0] slot_place;

    always_comb begin
      for (int c = 0; c < NumCtx; c++) begin
        held_bytes[c] = '0;
        held_idle_bytes[c] = '0;
        pend_bytes[c] = '0;
        pend_idle_bytes[c] = '0;
        for (int k = 0; k < 2; k++) begin
          if (held_valid[k] && IndexW'(held[k].group.ctx) == IndexW'(c)) begin
            if (held[k].group.idle) begin
              held_idle_bytes[c] = held_idle_bytes[c] + PlaceW'(held[k].piece[0].bytes);
            end else begin
              held_bytes[c] = held_bytes[c] + PlaceW'(held[k].piece[0].bytes);
            end
          end
        end
        if (dut.p_valid_q && IndexW'(cur.seg.ctx) == IndexW'(c)) begin
          if (cur.seg.idle) begin
            pend_idle_bytes[c] = pend_idle_bytes[c] + PlaceW'(dut.left_q);
          end else begin
            pend_bytes[c] = pend_bytes[c] + PlaceW'(dut.left_q);
          end
        end
        if (dut.next_valid_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c)) begin
          if (recent_q[0].seg.idle) begin
            pend_idle_bytes[c] = pend_idle_bytes[c] + PlaceW'(recent_q[0].seg.seg_bytes);
          end else if (dut.p_valid_q && IndexW'(cur.seg.ctx) == IndexW'(c) && !cur.seg.idle) begin
            pend_bytes[c] = pend_bytes[c] + PlaceW'(recent_q[0].seg.seg_bytes);
          end else begin
            pend_bytes[c] = pend_bytes[c] + PlaceW'(next_total);
          end
        end
        if (!(dut.p_valid_q && IndexW'(cur.seg.ctx) == IndexW'(c) && !cur.seg.idle)
            && !(dut.next_valid_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c)
                 && !recent_q[0].seg.idle)) begin
          pend_bytes[c] = pend_bytes[c] + PlaceW'(carry_q[c]);
        end
      end
      for (int k = 0; k < 2; k++) begin
        slot_place[k] = held[k].group.idle ? u_group_contract.idle_place_q[IndexW'(held[k].group.ctx)]
            : u_group_contract.place_q[IndexW'(held[k].group.ctx)];
        if (k == 1 && held[0].group.ctx == held[1].group.ctx
            && held[0].group.idle == held[1].group.idle) begin
          slot_place[k] = slot_place[k] + PlaceW'(held[0].piece[0].bytes);
        end
      end
    end

    // Chunk framing of the group contract before each held group and after
    // the last
    logic [2:0]           frame_in;
    logic [2:0][CtxW-1:0] frame_ctx;
    logic [2:0]           frame_out;

    always_comb begin
      frame_in[0]  = u_group_contract.in_chunk_q;
      frame_ctx[0] = u_group_contract.chunk_ctx_q;
      frame_out[0] = u_group_contract.in_chunk_q && u_group_contract.out_seen_q;
      for (int k = 0; k < 2; k++) begin
        frame_in[k+1] = held_valid[k] ? !held[k].group.chunk_last : frame_in[k];
        frame_ctx[k+1] = held_valid[k] ? held[k].group.ctx : frame_ctx[k];
        frame_out[k+1] = held_valid[k] ? !held[k].group.chunk_last
            && ((frame_in[k] && frame_out[k]) || held[k].piece[0].out_last) : frame_out[k];
      end
    end

    // Held-block state of every context along the pieces in flight, oldest
    // first, against the place the segment contract has reached
    logic [PosW-1:0] cur_full;
    logic [PosW-1:0] next_full;
    logic            cur_short;
    logic            next_short;
    logic [NumCtx-1:0] hold_plan;
    logic [NumCtx-1:0] hold_chain_ok;

    assign cur_full = cur_total >> 4;
    assign next_full = next_total >> 4;
    assign cur_short = cur.seg.flush && cur_total[3:0] != '0;
    assign next_short = recent_q[0].seg.flush && next_total[3:0] != '0;

    always_comb begin
      logic open;
      for (int c = 0; c < NumCtx; c++) begin
        hold_plan[c] = u_seg_contract.place_q[c].steal && u_seg_contract.place_q[c].left != '0
            && u_seg_contract.place_q[c].unit_left <= UnitBytesW'(u_seg_contract.place_q[c].unit_bytes[3:0]);
        hold_chain_ok[c] = 1'b1;
        open = u_group_contract.hold_open_q[c];
        for (int k = 0; k < 2; k++) begin
          if (held_valid[k] && IndexW'(held[k].group.ctx) == IndexW'(c) && !held[k].group.idle) begin
            hold_chain_ok[c] = hold_chain_ok[c] && held[k].piece[0].tail == open;
            open = held[k].piece[0].hold;
          end
        end
        if (dut.p_valid_q && IndexW'(cur.seg.ctx) == IndexW'(c) && !cur.seg.idle && cur_pieces != cur_sent) begin
          hold_chain_ok[c] = hold_chain_ok[c] && (cur.seg.tail && cur_sent == cur_full) == open;
          open = cur.seg.hold && !cur_short;
        end
        if (dut.next_valid_q && IndexW'(recent_q[0].seg.ctx) == IndexW'(c) && !recent_q[0].seg.idle
            && next_pieces != '0) begin
          hold_chain_ok[c] = hold_chain_ok[c] && (recent_q[0].seg.tail && next_full == '0) == open;
          open = recent_q[0].seg.hold && !next_short;
        end
        hold_chain_ok[c] = hold_chain_ok[c] && open == hold_plan[c];
      end
    end

    logic [PosW-1:0] cur_out_index;

    assign cur_out_index = cur.seg.tail ? cur_full : cur.seg.hold ? cur_full - PosW'(2) : cur_pieces - 1'b1;

    assign cur = dut.next_valid_q ? recent_q[1] : recent_q[0];
    assign cur_total = PosW'(cur.seg.seg_bytes) + (cur.seg.chunk_first ? PosW'(cur.seg.open_bytes) : '0);
    assign cur_pieces = (cur_total >> 4) + PosW'(cur.seg.flush && cur_total[3:0] != '0);
    assign cur_sent = (cur_total - PosW'(dut.left_q)) >> 4;
    assign next_total = PosW'(recent_q[0].seg.seg_bytes)
        + (recent_q[0].seg.chunk_first ? PosW'(recent_q[0].seg.open_bytes) : '0);
    assign next_pieces = (next_total >> 4) + PosW'(recent_q[0].seg.flush && next_total[3:0] != '0);
    assign held_groups = 2'(dut.u_out.main_valid_q) + 2'(dut.u_out.skid_valid_q);
    assign tracked_out = known_q && !emitted_q;

    always_comb begin
      queued = '0;
      found = 1'b0;
      track_slot = piece_index - out_piece_q;
      for (int i = 0; i < OrderDepth; i++) begin
        if (32'(i) < 32'(order_count_q)) begin
          queued = queued + order_pieces_q[i];
          if (order_serial_q[i] == emit_q.serial) begin
            found = 1'b1;
          end else if (!found) begin
            track_slot = track_slot + order_pieces_q[i];
          end
        end
      end
    end

    assign in_flight = PosW'(held_groups) + (dut.p_valid_q ? cur_pieces - cur_sent : '0)
        + (dut.next_valid_q ? next_pieces : '0);

    always_comb begin
      if (rst_n) begin
        assert (!dut.u_out.skid_valid_q || dut.u_out.main_valid_q);
        for (int i = 0; i + 1 < OrderDepth; i++) begin
          if (32'(i) + 1 < 32'(order_count_q)) begin
            assert (order_seg_q[i+1].chunk_first == order_seg_q[i].last_piece);
            assert (order_seg_q[i].last_piece || order_seg_q[i+1].ctx == order_seg_q[i].ctx);
            assert (order_seg_q[i].last_piece || order_seg_q[i+1].idle == order_seg_q[i].idle);
            assert (order_seg_q[i].last_piece
                    || order_out_before_q[i+1] == (order_out_before_q[i] || order_seg_q[i].out_last));
            assert (!order_seg_q[i+1].chunk_first || !order_out_before_q[i+1]);
          end
        end
        if (order_count_q != '0) begin
          assert (u_group_contract.in_chunk_q == (out_piece_q != '0 || !order_seg_q[0].chunk_first));
          assert (!u_group_contract.in_chunk_q || u_group_contract.chunk_ctx_q == order_seg_q[0].ctx);
          assert (!u_group_contract.in_chunk_q || u_group_contract.out_seen_q
                  == (order_out_before_q[0] || (order_seg_q[0].out_last && head_out_index < out_piece_q)));
        end
        assert (hold_chain_ok == '1);
        if (u_group_contract.stalled_q) begin
          assert (dut.u_out.main_valid_q && u_group_contract.stalled_group_q == held[0].group
                  && u_group_contract.stalled_lane_valid_q == held[0].lane_valid
                  && u_group_contract.stalled_piece_q == held[0].piece);
        end
        assert (32'(order_count_q) <= OrderDepth);
        assert (queued - out_piece_q == in_flight);
        assert (order_count_q == '0 || out_piece_q < order_pieces_q[0]);
        assert (order_count_q != '0 || out_piece_q == '0);
        for (int i = 0; i < OrderDepth; i++) begin
          if (32'(i) < 32'(order_count_q)) begin
            assert (order_pieces_q[i] != '0 && order_pieces_q[i] <= PosW'(MaxChunk / 16 + 1));
            assert (order_pieces_q[i] == queue_pieces[i] && queue_ok[i]);
            assert (order_serial_q[i] == serial_q - SerialW'(order_count_q) + SerialW'(i));
          end
        end
        if (ByteHelpers) begin
          assert (!tracked_out || found);
        end
        if (dut.p_valid_q) begin
          if (dut.first_group_q && cur.seg.chunk_first) begin
            assert (!frame_in[2]);
          end else begin
            assert (frame_in[2] == !((cur.seg.chunk_last && !cur.seg.last_piece)
                || (cur.seg.last_piece && !dut.first_group_q && !cur.seg.flush
                    && dut.left_q < LeftW'(16))));
            assert (!frame_in[2] || frame_ctx[2] == cur.seg.ctx);
            assert (!frame_in[2] || frame_out[2] == (cur.out_before || (cur.seg.out_last && cur_out_index < cur_sent)));
          end
        end else begin
          assert (frame_in[2] == (recent_valid_q[0] && !recent_q[0].seg.chunk_last
                                  && !recent_q[0].seg.last_piece));
          assert (!frame_in[2] || frame_ctx[2] == recent_q[0].seg.ctx);
          assert (!frame_in[2] || frame_out[2] == (recent_q[0].out_before || recent_q[0].seg.out_last));
        end
        if (recent_valid_q[0] && !recent_q[0].seg.chunk_last) begin
          assert (next_pieces != '0);
        end
        for (int c = 0; c < NumCtx; c++) begin
          assert (u_group_contract.place_q[c] + held_bytes[c] + pend_bytes[c] == ctx_bytes_q[c]);
          assert (u_group_contract.idle_place_q[c] + held_idle_bytes[c] + pend_idle_bytes[c]
                  == idle_bytes_q[c]);
        end
        for (int k = 0; k < 2; k++) begin
          if (held_valid[k]) begin
            assert (held[k].lane_valid == '1);
            assert (held[k].piece[0].bytes != '0 && held[k].piece[0].bytes <= PieceBytesW'(16));
            assert (!held[k].piece[0].hold || held[k].piece[0].bytes == PieceBytesW'(16));
            assert (!held[k].piece[0].tail || held[k].piece[0].bytes != PieceBytesW'(16));
            assert (!(held[k].piece[0].hold && held[k].piece[0].tail));
            assert (!held[k].group.idle || (!held[k].piece[0].hold && !held[k].piece[0].tail));
            assert (slot_exp[k].group == held[k].group && slot_exp[k].piece.bytes == held[k].piece[0].bytes
                    && slot_exp[k].piece.hold == held[k].piece[0].hold
                    && slot_exp[k].piece.tail == held[k].piece[0].tail
                    && slot_exp[k].piece.out_last == held[k].piece[0].out_last);
            assert (32'(held[k].group.ctx) < NumCtx);
            assert (held[k].group.chunk_first == !frame_in[k]);
            assert (held[k].group.chunk_first || held[k].group.ctx == frame_ctx[k]);
            assert (!(frame_in[k] && frame_out[k] && !held[k].piece[0].hold));
            assert (!(held[k].piece[0].out_last && ((frame_in[k] && frame_out[k])
                                                    || held[k].piece[0].hold)));
            if (!ByteHelpers) begin
            end else if (tracked_out && track_slot == PosW'(k)) begin
              assert (IndexW'(held[k].group.ctx) == track_ctx_q
                      && slot_place[k] + PlaceW'(emit_pos_q[3:0]) == track_place_q);
              assert (held[k].piece[0].data == BlockW'(track_value_q) << {emit_pos_q[3:0], 3'b000});
              assert (held[k].piece[0].bytes == piece_flags.bytes
                      && held[k].piece[0].hold == piece_flags.hold
                      && held[k].piece[0].tail == piece_flags.tail
                      && held[k].piece[0].out_last == piece_flags.out_last
                      && (!track_failed_q || held[k].piece[0].fail));
              assert (held[k].group.ctx == emit_q.seg.ctx && held[k].group.unit == emit_q.seg.unit
                      && held[k].group.fail == emit_q.seg.fail && held[k].group.idle == emit_q.seg.idle
                      && held[k].group.chunk_first == (emit_q.seg.chunk_first && first_group)
                      && held[k].group.unit_begin == (emit_q.seg.unit_begin && first_group)
                      && held[k].group.tq_pop == (emit_q.seg.tq_pop && first_group)
                      && held[k].group.chunk_last
                         == (emit_q.seg.last_piece && group_index == last_group));
            end else begin
              assert (held[k].piece[0].data == '0);
            end
          end
        end
        assert (!recent_valid_q[0] || recent_q[0].serial == serial_q - SerialW'(next_pieces != '0));
        assert (!recent_valid_q[1] || recent_q[1].serial
                == recent_q[0].serial - SerialW'(g_helpers.rec_pieces[1] != '0));
        for (int i = 0; i < OrderDepth; i++) begin
          for (int k = 0; k < 2; k++) begin
            if (32'(i) < 32'(order_count_q) && recent_valid_q[k] && g_helpers.rec_pieces[k] != '0
                && order_serial_q[i] == recent_q[k].serial) begin
              assert (order_seg_q[i] == recent_q[k].seg && order_out_before_q[i] == recent_q[k].out_before
                      && order_pieces_q[i] == g_helpers.rec_pieces[k]);
            end
          end
        end
        if (dut.next_valid_q && next_pieces != '0) begin
          assert (order_count_q != '0 && order_serial_q[order_count_q-1] == recent_q[0].serial
                  && order_pieces_q[order_count_q-1] == next_pieces
                  && order_seg_q[order_count_q-1] == recent_q[0].seg
                  && order_out_before_q[order_count_q-1] == recent_q[0].out_before);
        end
        if (dut.p_valid_q && cur_pieces != cur_sent) begin
          assert (order_count_q != '0);
          if (dut.next_valid_q && next_pieces != '0) begin
            assert (order_count_q >= 2 && order_serial_q[order_count_q-2] == cur.serial
                    && order_pieces_q[order_count_q-2] == cur_pieces
                    && order_seg_q[order_count_q-2] == cur.seg
                    && order_out_before_q[order_count_q-2] == cur.out_before);
          end else begin
            assert (order_serial_q[order_count_q-1] == cur.serial
                    && order_pieces_q[order_count_q-1] == cur_pieces
                    && order_seg_q[order_count_q-1] == cur.seg
                    && order_out_before_q[order_count_q-1] == cur.out_before);
          end
        end
      end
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

  // A stealing pair of one I/O with a group of another I/O between its held
  // block and its tail
  logic [NumCtx-1:0] pair_split_q;
  logic              live_taken;
  logic              tail_taken;

  assign live_taken = take && group_tracked && !ing_seq_group.idle && !ing_seq_group.fail;

  always_comb begin
    tail_taken = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      tail_taken = tail_taken || (ing_seq_lane_valid[l] && ing_seq_piece[l].tail && !ing_seq_piece[l].fail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_split_q <= '0;
    end else if (take && group_tracked && !ing_seq_group.idle) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (IndexW'(ing_seq_group.ctx) == IndexW'(c)) begin
          pair_split_q[c] <= 1'b0;
        end else if (live_taken && u_group_contract.hold_open_q[c]) begin
          pair_split_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      interleaved_tail : cover (live_taken && tail_taken && pair_split_q[IndexW'(ing_seq_group.ctx)]);
      carried_after_other_chunk :
      cover (take && seen && carried_q && other_chunk_q && ing_seq_group.chunk_first);
      held_then_tail_in_chunk :
      cover (take && ing_seq_piece[0].tail && hold_in_chunk_q && !ing_seq_group.fail);
      tracked_byte_in_tail : cover (take && seen && piece_flags.tail);
    end
  end

endmodule
