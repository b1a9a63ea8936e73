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
    localparam int IndexW     = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int ChunkDepth = 8,
    localparam int PlaceW     = 16,
    localparam int AddrW      = 16,
    localparam int BeatIdxW   = AddrW - ShiftW,
    localparam int PosW       = ChunkBytesW + 1,
    localparam int MaxChunk   = 64,
    localparam int MaxIo      = 128
) (
    input logic clk,
    input logic rst_n,

    // Segments and the headers and plan records behind them
    input logic                        ctx_ing_seg_valid,
    input seg_t                        ctx_ing_seg,
    input logic                        hdr_valid,
    input logic                        hdr_ready,
    input chunk_hdr_t                  hdr,
    input logic                        accept,
    input logic       [    IndexW-1:0] accept_ctx,
    input logic                        accept_failed,
    input logic       [UnitBytesW-1:0] accept_unit_bytes,
    input logic       [           7:0] accept_unit,
    input logic       [           1:0] accept_block,
    input logic       [  IoBytesW-1:0] accept_bytes,
    input logic       [           2:0] accept_units,
    input logic       [           5:0] accept_end,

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

  // Headers, as the chunk header contract gives them, and held while the
  // planner does not take them
  logic       hdr_wait_q;
  chunk_hdr_t hdr_wait_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wait_q <= 1'b0;
    end else begin
      hdr_wait_q <= hdr_valid && !hdr_ready;
    end
  end

  always_ff @(posedge clk) begin
    hdr_wait_value_q <= hdr;
  end

  always_comb begin
    if (rst_n && hdr_wait_q) begin
      assume (hdr_valid && hdr == hdr_wait_value_q);
    end
    if (hdr_valid) begin
      assume (32'(hdr.ctx) < NumCtx);
      assume (hdr.bad ? hdr.bytes == ChunkBytesW'(BeatBytes) :
                        hdr.bytes != '0 && hdr.bytes <= ChunkBytesW'(MaxChunk));
    end
  end

  // Plan records as intake writes them, for a context whose I/O has ended
  logic      [    NumCtx-1:0] io_open;
  plan_rec_t                  rec;
  logic                       tailed;
  logic      [UnitBytesW-1:0] held_at;
  logic      [UnitBytesW-1:0] io_span;

  assign tailed  = accept_unit_bytes[3:0] != '0;
  assign held_at = {accept_unit_bytes[UnitBytesW-1:4], 4'b0000};
  assign io_span = UnitBytesW'({accept_block, 4'b0000}) + UnitBytesW'(accept_bytes);

  always_comb begin
    if (accept) begin
      assume (!io_open[accept_ctx]);
      assume (accept_unit_bytes >= UnitBytesW'(16) && accept_unit_bytes <= UnitBytesW'(48));
      assume (accept_bytes != '0 && accept_bytes <= IoBytesW'(MaxIo));
      if (!accept_failed) begin
        assume (UnitBytesW'({accept_block, 4'b0000}) + UnitBytesW'(16) <= accept_unit_bytes);
        assume (io_span == UnitBytesW'(accept_units) * accept_unit_bytes + UnitBytesW'(accept_end));
        assume (accept_end != '0 && UnitBytesW'(accept_end) <= accept_unit_bytes);
        if (tailed) begin
          assume (UnitBytesW'(accept_end) == accept_unit_bytes ||
                  (accept_end[3:0] == '0 && UnitBytesW'(accept_end) < held_at));
        end else begin
          assume (accept_end[3:0] == '0);
        end
      end
    end
  end

  always_comb begin
    rec            = '0;
    rec.failed     = accept_failed;
    rec.unit_bytes = accept_unit_bytes;
    rec.unit       = UnitW'(accept_unit);
    rec.block      = BlockIdxW'(accept_block);
    rec.io_left    = accept_bytes;
    rec.unit_left  = accept_unit_bytes - UnitBytesW'({accept_block, 4'b0000});
    rec.io_first   = 1'b1;
    rec.steal      = tailed && !accept_failed;
  end

  // Segments of an I/O whose plan record failed carry fail. The segment
  // contract lets a raced bad chunk reopen that question, so we pin it here.
  logic [NumCtx-1:0] rec_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_failed_q <= '0;
    end else if (accept) begin
      rec_failed_q[accept_ctx] <= accept_failed;
    end
  end

  always_comb begin
    if (rst_n && ctx_ing_seg_valid && !ctx_ing_seg.idle && rec_failed_q[IndexW'(ctx_ing_seg.ctx)]) begin
      assume (ctx_ing_seg.fail);
    end
  end

  // Segment contract, assumed
  /* verilator lint_off PINCONNECTEMPTY */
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
      .start_valid   (accept),
      .start_ready   (1'b1),
      .start_ctx     (CtxW'(accept_ctx)),
      .start_rec     (rec),
      .seg_valid     (ctx_ing_seg_valid),
      .seg_ready     (ing_ctx_seg_ready),
      .seg           (ctx_ing_seg),
      .chunk_begin   (),
      .chunk_done    (),
      .chunk_ctx     (),
      .chunk_eg_bytes(),
      .chunk_io_end  (),
      .chunks_open   (),
      .io_open       (io_open)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
    seg_t              seg;
    logic [AddrW-1:0]  addr;
    logic [PlaceW-1:0] place;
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
            + BeatIdxW'((32'(chunk_off_q) + 32'(ctx_ing_seg.seg_bytes) + BeatBytes - 1) / BeatBytes);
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
  assign group_index = piece_index / PosW'(Lanes);
  assign last_group  = (emit_pieces - 1'b1) / PosW'(Lanes);
  assign first_group = group_index == '0;

  always_comb begin
    piece_flags       = '0;
    piece_flags.bytes = is_short ? PieceBytesW'(emit_sum[3:0]) : PieceBytesW'(16);
    piece_flags.hold  = emit_q.seg.hold && piece_index == emit_full - 1'b1;
    piece_flags.tail  = emit_q.seg.tail && is_short;
    if (emit_q.seg.tail) begin
      piece_flags.out_last = emit_q.seg.out_last && is_short;
    end else if (emit_q.seg.hold) begin
      piece_flags.out_last = emit_q.seg.out_last && piece_index + 2'd2 == emit_full;
    end else begin
      piece_flags.out_last = emit_q.seg.out_last && piece_index + 1'b1 == emit_pieces;
    end
  end

  // Check every byte of every group that leaves
  logic take;
  logic stray;
  logic seen;
  logic value_ok;
  logic piece_ok;
  logic group_ok;
  logic twice;
  logic early;

  assign take = ing_seq_valid && seq_ing_ready;

  always_comb begin
    logic [PlaceW-1:0] place;
    logic              here;
    logic [       7:0] data_byte;
    stray    = 1'b0;
    seen     = 1'b0;
    value_ok = 1'b1;
    piece_ok = 1'b1;
    group_ok = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      for (int j = 0; j < 16; j++) begin
        place = piece_place[l] + PlaceW'(j);
        data_byte = ing_seq_piece[l].data[8*j+:8];
        here = ing_seq_lane_valid[l] && placed_q && IndexW'(ing_seq_group.ctx) == track_ctx_q
            && ing_seq_group.idle == track_idle_q && place == track_place_q
            && j < 32'(ing_seq_piece[l].bytes);
        if (data_byte != '0 && !here) begin
          stray = 1'b1;
        end
        if (here) begin
          seen = 1'b1;
          value_ok = data_byte == track_value_q;
          piece_ok = known_q && 32'(l) == 32'(piece_index) % Lanes
              && 32'(j) == 32'(emit_pos_q[3:0])
              && ing_seq_piece[l].bytes == piece_flags.bytes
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
        end
      end
    end
  end

  assign twice = take && seen && emitted_q;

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
    end
  end

  // Reachability
  logic       other_chunk_q;
  logic [1:0] hold_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_chunk_q <= 1'b0;
    end else if (carried_q && !known_q && seg_fire && IndexW'(ctx_ing_seg.ctx) != track_ctx_q) begin
      other_chunk_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      carried_after_other_chunk :
      cover (take && seen && carried_q && other_chunk_q && ing_seq_group.chunk_first);
      held_then_tail_in_chunk :
      cover (take && ing_seq_piece[0].tail && !ing_seq_group.chunk_first && !ing_seq_group.fail
             && u_group_contract.in_chunk_q);
    end
  end

endmodule
