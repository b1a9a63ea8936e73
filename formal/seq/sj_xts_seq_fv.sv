// Formal harness of one direction's sequencer with its lane and cut cipher
module sj_xts_seq_fv
  import sj_pkg::*;
  import sj_fv_pkg::*;
#(
    parameter bit Decrypt = 1'b0,
    parameter int Lanes = 1,
    localparam int NumCtx = 4,
    localparam int NumNs = 2,
    localparam int IndexW = $clog2(NumCtx),
    localparam int PlaceW = 8,
    localparam int CreditW = $clog2(Lanes + 1),
    localparam int CountW = 5,
    localparam int IndexCountW = 5
) (
    input logic clk,
    input logic rst_n,

    // Piece groups, data aside
    input logic                     ing_seq_valid,
    input group_t                   ing_seq_group,
    input logic   [      Lanes-1:0] ing_seq_lane_valid,
    input logic   [      Lanes-1:0][PieceBytesW-1:0] piece_bytes,
    input logic   [      Lanes-1:0]                  piece_fail,
    input logic   [      Lanes-1:0]                  piece_hold,
    input logic   [      Lanes-1:0]                  piece_tail,
    input logic   [      Lanes-1:0]                  piece_out_last,

    // Units outside the data path
    input logic                                twk_seq_tq_valid,
    input tweak_ent_t                          twk_seq_tq_free,
    input logic                                twk_seq_init_valid,
    input logic       [  CtxW-1:0]             twk_seq_init_ctx,
    input tweak_rec_t                          twk_seq_init_free,
    input key_rsp_t                            km_seq_key,
    input logic       [ NumNs-1:0]             scope_seq_enable,
    input logic       [ NumNs-1:0][EpochW-1:0] scope_seq_epoch,
    input logic                                twk_seq_lane_valid,
    input logic       [BlockW-1:0]             twk_seq_lane_block,
    input logic                                twk_seq_bubble,

    // Stealing unit and egress
    input logic                     cts_seq_recomb_valid,
    input logic       [ BlockW-1:0] cts_seq_recomb_block,
    input logic                     cts_seq_recomb_fail,
    input logic                     cts_seq_credit,
    input logic       [CreditW-1:0] eg_seq_credit,
    input logic                     cts_eg_valid,
    input out_piece_t               cts_eg_piece,

    // Tracked byte
    input logic [       CtxW-1:0] track_ctx,
    input logic [IndexCountW-1:0] track_index,
    input logic [            7:0] track_value
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);
  localparam bit TweakSlot = (Lanes == 1) && !Decrypt;

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  // Design under test
  tweak_ent_t                         twk_seq_tq;
  tweak_rec_t                         twk_seq_init_rec;
  logic                               seq_ing_ready;
  piece_t     [Lanes-1:0]             ing_seq_piece;
  logic                               seq_twk_tq_ready;
  logic                               seq_twk_init_ready;
  logic                               seq_km_rd;
  logic       [SlotW-1:0]             seq_km_slot;
  logic       [Lanes-1:0]             seq_lane_valid;
  logic       [Lanes-1:0][BlockW-1:0] seq_lane_block;
  logic       [Lanes-1:0]             seq_lane_key256;
  lane_tag_t  [Lanes-1:0]             seq_lane_tag;
  logic       [Lanes-1:0]             lane_in_valid;
  logic       [Lanes-1:0][BlockW-1:0] lane_in_block;
  logic       [Lanes-1:0][  KeyW-1:0] lane_in_key;
  logic       [Lanes-1:0]             lane_in_key256;
  lane_tag_t  [Lanes-1:0]             lane_in_tag;
  logic       [Lanes-1:0]             lane_seq_valid;
  logic       [Lanes-1:0][BlockW-1:0] lane_seq_block;
  lane_tag_t  [Lanes-1:0]             lane_seq_tag;
  logic       [Lanes-1:0]             seq_cts_valid;
  seq_piece_t [Lanes-1:0]             seq_cts_piece;
  logic                               seq_cts_recomb_ready;
  logic                               seq_reg_err_valid;
  err_rpt_t                           seq_reg_err;

  sj_xts_seq #(
      .Lanes    (Lanes),
      .NumCtx   (NumCtx),
      .NumNs    (NumNs),
      .Decrypt  (Decrypt),
      .TweakSlot(TweakSlot)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_seq_valid       (ing_seq_valid),
      .seq_ing_ready       (seq_ing_ready),
      .ing_seq_group       (ing_seq_group),
      .ing_seq_lane_valid  (ing_seq_lane_valid),
      .ing_seq_piece       (ing_seq_piece),
      .twk_seq_tq_valid    (twk_seq_tq_valid),
      .seq_twk_tq_ready    (seq_twk_tq_ready),
      .twk_seq_tq          (twk_seq_tq),
      .twk_seq_init_valid  (twk_seq_init_valid),
      .seq_twk_init_ready  (seq_twk_init_ready),
      .twk_seq_init_ctx    (twk_seq_init_ctx),
      .twk_seq_init_rec    (twk_seq_init_rec),
      .seq_km_rd           (seq_km_rd),
      .seq_km_slot         (seq_km_slot),
      .km_seq_key          (km_seq_key),
      .scope_seq_enable    (scope_seq_enable),
      .scope_seq_epoch     (scope_seq_epoch),
      .twk_seq_lane_valid  (TweakSlot && twk_seq_lane_valid),
      .twk_seq_bubble      (TweakSlot && twk_seq_bubble),
      .seq_lane_valid      (seq_lane_valid),
      .seq_lane_block      (seq_lane_block),
      .seq_lane_key256     (seq_lane_key256),
      .seq_lane_tag        (seq_lane_tag),
      .lane_seq_valid      (lane_seq_valid),
      .lane_seq_block      (lane_seq_block),
      .lane_seq_tag        (lane_seq_tag),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .cts_seq_credit      (cts_seq_credit),
      .eg_seq_credit       (eg_seq_credit),
      .seq_reg_err_valid   (seq_reg_err_valid),
      .seq_reg_err         (seq_reg_err)
  );

  sj_lane_feed #(
      .Lanes    (Lanes),
      .TweakSlot(TweakSlot)
  ) u_lane_feed (
      .seq_lane_valid (seq_lane_valid),
      .seq_lane_block (seq_lane_block),
      .seq_lane_key256(seq_lane_key256),
      .seq_lane_tag   (seq_lane_tag),
      .km_lane_key    (km_seq_key.key),
      .twk_lane_valid (twk_seq_lane_valid),
      .twk_lane_block (twk_seq_lane_block),
      .twk_lane_key   (km_seq_key.key),
      .twk_lane_key256(1'b0),
      .lane_in_valid  (lane_in_valid),
      .lane_in_block  (lane_in_block),
      .lane_in_key    (lane_in_key),
      .lane_in_key256 (lane_in_key256),
      .lane_in_tag    (lane_in_tag)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    sj_aes_lane #(
        .TagW   (LaneTagW),
        .Decrypt(Decrypt)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lane_in_valid[lane]),
        .in_block (lane_in_block[lane]),
        .in_key   (lane_in_key[lane]),
        .in_key256(lane_in_key256[lane]),
        .in_tag   (lane_in_tag[lane]),
        .out_valid(lane_seq_valid[lane]),
        .out_block(lane_seq_block[lane]),
        .out_tag  (lane_seq_tag[lane])
    );
  end

  // Contracts the sequencer drives
  logic track_in_q;
  logic [Lanes-1:0][PlaceW-1:0] piece_place;
  logic [Lanes-1:0][IndexCountW-1:0] piece_index;
  logic [Lanes-1:0] piece_held;
  logic [$clog2(EgressDepth + 1)+1:0] outstanding;
  logic recomb_taken;

  sj_lane_contract #(
      .Lanes(Lanes)
  ) u_lane_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_lane_valid(lane_in_valid),
      .seq_lane_tag  (lane_in_tag),
      .lane_seq_valid(lane_seq_valid),
      .lane_seq_tag  (lane_seq_tag)
  );

  sj_piece_contract #(
      .Lanes(Lanes),
      .NumCtx(NumCtx),
      .Decrypt(Decrypt),
      .PlaceW(PlaceW),
      .PieceCountW(IndexCountW)
  ) u_piece_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_cts_valid (seq_cts_valid),
      .seq_cts_piece (seq_cts_piece),
      .eg_seq_credit (eg_seq_credit),
      .cts_seq_credit(cts_seq_credit),
      .track_valid   (1'b1),
      .track_ctx     (track_ctx),
      .track_piece   (track_index),
      .track_offset  (4'd0),
      .track_plain   (track_value),
      .piece_place   (piece_place),
      .piece_index   (piece_index),
      .piece_held    (piece_held),
      .outstanding   (outstanding)
  );

  sj_recomb_issue_contract #(
      .Lanes(Lanes)
  ) u_recomb_issue_contract (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .recomb_taken        (recomb_taken)
  );

  // Tracked piece, picked by its context and its index in the context's
  // stream, and fixed from the start
  logic [CtxW+IndexCountW+7:0] track_prev_q;

  always_ff @(posedge clk) begin
    track_prev_q <= {track_ctx, track_index, track_value};
  end

  always_comb begin
    assume (int'(track_ctx) < NumCtx);
    assume (track_value != 8'd0);
    if (!start_q) begin
      assume (track_prev_q == {track_ctx, track_index, track_value});
    end
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !start_q);
  end

  // Group input. Every byte is zero but byte 0 of the tracked piece. Every
  // data operation of the sequencer treats all byte lanes alike, so byte 0
  // stands for any byte of a block.
  logic group_fire;
  logic [NumCtx-1:0] in_held_q;
  logic [IndexCountW-1:0] in_count_q;
  logic [IndexW-1:0] group_index;
  logic group_known;
  logic group_in_track_ctx;
  logic group_has_track;
  logic group_hold_waits;
  logic [Lanes-1:0] lane_has_track;
  logic [IndexCountW-1:0] group_pieces;
  logic [IndexCountW-1:0] track_lane;

  assign group_fire = ing_seq_valid && seq_ing_ready;
  assign group_index = IndexW'(ing_seq_group.ctx);
  assign group_known = int'(ing_seq_group.ctx) < NumCtx;
  assign group_in_track_ctx = ing_seq_lane_valid[0] && (ing_seq_group.ctx == track_ctx);
  assign group_has_track = |lane_has_track;

  // Lanes fill from lane 0, so lane i holds the context's piece
  // in_count_q + i
  always_comb begin
    group_pieces = '0;
    track_lane = '0;
    group_hold_waits = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_has_track[lane] = group_in_track_ctx && ing_seq_lane_valid[lane]
          && (in_count_q + IndexCountW'(lane) == track_index);
      if (lane_has_track[lane]) begin
        track_lane = IndexCountW'(lane);
      end
      if (group_in_track_ctx && ing_seq_lane_valid[lane]) begin
        group_pieces = group_pieces + 1'b1;
      end
      if (ing_seq_lane_valid[lane] && piece_hold[lane]) begin
        group_hold_waits = 1'b1;
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (ing_seq_lane_valid[lane] && piece_tail[lane]) begin
        group_hold_waits = 1'b0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      ing_seq_piece[lane] = '0;
      ing_seq_piece[lane].bytes = piece_bytes[lane];
      ing_seq_piece[lane].fail = piece_fail[lane];
      ing_seq_piece[lane].hold = piece_hold[lane];
      ing_seq_piece[lane].tail = piece_tail[lane];
      ing_seq_piece[lane].out_last = piece_out_last[lane];
      ing_seq_piece[lane].data[7:0] = lane_has_track[lane] ? track_value : 8'd0;
    end
  end

  // Piece groups as the ingress contract promises
  sj_group_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .NumCtx(NumCtx),
      .PlaceW(4)
  ) u_group_contract (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_seq_valid     (ing_seq_valid),
      .seq_ing_ready     (seq_ing_ready),
      .ing_seq_group     (ing_seq_group),
      .ing_seq_lane_valid(ing_seq_lane_valid),
      .ing_seq_piece     (ing_seq_piece),
      .piece_place       (),
      .group_tracked     ()
  );

  // The count guard keeps the tracked piece's number from wrapping
  always_comb begin
    if (ing_seq_valid && group_in_track_ctx) begin
      assume (int'(in_count_q) + int'(group_pieces) < 2 ** IndexCountW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_held_q  <= '0;
      in_count_q <= '0;
    end else if (group_fire) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (ing_seq_lane_valid[lane] && group_known && !ing_seq_group.idle) begin
          in_held_q[group_index] <= piece_hold[lane];
        end
      end
      in_count_q <= in_count_q + group_pieces;
    end
  end

  // Tweak queue, record initialisation and keys are free, but every tweak is
  // zero. The cut cipher cancels a tweak anyway, and a constant zero keeps
  // 128-bit tweaks out of the solver.
  always_comb begin
    twk_seq_tq = twk_seq_tq_free;
    twk_seq_tq.tweak = '0;
    twk_seq_init_rec = twk_seq_init_free;
    twk_seq_init_rec.tweak = '0;
    assume (int'(twk_seq_init_ctx) < NumCtx);
  end

  // Stealing unit, as its contract promises. The harness keeps its own view
  // of the offer and the tracked context's held block for the helpers.
  logic recomb_waiting;

  sj_recomb_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_recomb_contract (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .cts_seq_credit      (cts_seq_credit),
      .recomb_waiting      (recomb_waiting)
  );

  logic offer_due_q;
  logic offer_prev_q;
  logic [BlockW:0] offer_prev_block_q;
  logic [CtxW-1:0] tail_ctx_q;
  logic [BlockW-1:0] tail_data_q;
  logic [PieceBytesW-1:0] tail_bytes_q;
  logic tail_fail_q;
  logic [BlockW-1:0] held_data_q;
  logic held_fail_q;
  logic [BlockW-1:0] join_block;
  logic [CountW-1:0] hold_credit_q;
  logic [CountW-1:0] hold_sent;
  logic [Lanes-1:0] tail_out;
  logic [Lanes-1:0] hold_out;

  always_comb begin
    hold_sent = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      tail_out[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].tail;
      hold_out[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].hold;
      hold_sent = hold_sent + CountW'(hold_out[lane]);
    end
  end

  always_comb begin
    for (int index = 0; index < BlockW / 8; index++) begin
      join_block[8*index+:8] = (PieceBytesW'(index) < tail_bytes_q) ? tail_data_q[8*index+:8]
          : held_data_q[8*index+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_due_q  <= 1'b0;
      offer_prev_q <= 1'b0;
    end else begin
      if (|tail_out) begin
        offer_due_q <= 1'b1;
      end else if (cts_seq_recomb_valid && seq_cts_recomb_ready) begin
        offer_due_q <= 1'b0;
      end
      offer_prev_q <= cts_seq_recomb_valid && !seq_cts_recomb_ready;
    end
  end

  always_ff @(posedge clk) begin
    offer_prev_block_q <= {cts_seq_recomb_fail, cts_seq_recomb_block};
    for (int lane = 0; lane < Lanes; lane++) begin
      if (tail_out[lane]) begin
        tail_ctx_q   <= seq_cts_piece[lane].ctx;
        tail_data_q  <= seq_cts_piece[lane].data;
        tail_bytes_q <= seq_cts_piece[lane].bytes;
        tail_fail_q  <= seq_cts_piece[lane].fail;
      end
      if (hold_out[lane] && (seq_cts_piece[lane].ctx == track_ctx)) begin
        held_data_q <= seq_cts_piece[lane].data;
        held_fail_q <= seq_cts_piece[lane].fail;
      end
    end
  end

  // Egress credits, as the egress contract promises. A tail's credit stands
  // for its C_m, whose timing comes from the stealing unit's C_m contract.
  logic [$clog2(EgressDepth + 2 * Lanes + 1)-1:0] credit_owed;

  sj_cm_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_cm_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_cts_valid(seq_cts_valid),
      .seq_cts_piece(seq_cts_piece),
      .cts_eg_valid (cts_eg_valid),
      .cts_eg_piece (cts_eg_piece),
      .cm_waiting   ()
  );

  sj_credit_contract #(
      .Assume(1'b1),
      .Lanes (Lanes)
  ) u_credit_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_eg_valid (seq_cts_valid),
      .seq_eg_piece (seq_cts_piece),
      .cts_eg_valid (cts_eg_valid),
      .eg_seq_credit(eg_seq_credit),
      .credit_owed  (credit_owed)
  );

  // Held block credits, for the helpers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_credit_q <= '0;
    end else begin
      hold_credit_q <= hold_credit_q + hold_sent - CountW'(cts_seq_credit);
    end
  end

  // The tracked byte's piece as it went in
  logic [PieceBytesW-1:0] track_bytes_q;
  logic track_hold_q;
  logic track_tail_q;
  logic track_last_q;
  logic track_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
    end else if (group_fire && group_has_track) begin
      track_in_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_fire && group_has_track) begin
      track_bytes_q <= piece_bytes[track_lane];
      track_hold_q  <= piece_hold[track_lane];
      track_tail_q  <= piece_tail[track_lane];
      track_last_q  <= piece_out_last[track_lane];
      track_fail_q  <= piece_fail[track_lane] || ing_seq_group.fail || ing_seq_group.idle;
    end
  end

  // And as it leaves. The helpers follow lane 0 under the names out and
  // out_valid.
  seq_piece_t out;
  logic out_valid;
  logic [IndexCountW-1:0] out_count_q;
  logic [Lanes-1:0] out_lane_in_ctx;
  logic [Lanes-1:0][IndexCountW-1:0] out_lane_index;
  logic [Lanes-1:0] out_lane_track;
  logic [IndexCountW-1:0] out_pieces;
  logic out_in_track_ctx;
  logic out_has_track;

  assign out = seq_cts_piece[0];
  assign out_valid = seq_cts_valid[0];

  always_comb begin
    out_pieces = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      out_lane_in_ctx[lane] = seq_cts_valid[lane] && !seq_cts_piece[lane].recomb
          && (seq_cts_piece[lane].ctx == track_ctx);
      out_lane_index[lane] = out_count_q + out_pieces;
      out_lane_track[lane] = out_lane_in_ctx[lane] && (out_lane_index[lane] == track_index);
      out_pieces = out_pieces + IndexCountW'(out_lane_in_ctx[lane]);
    end
  end

  assign out_in_track_ctx = out_lane_in_ctx[0];
  assign out_has_track = |out_lane_track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + out_pieces;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_out
    seq_piece_t piece;
    logic [7:0] expect_byte;

    assign piece = seq_cts_piece[lane];
    assign expect_byte = piece.fail ? 8'd0 : (piece.tail ? track_value : (track_value ^ MaskByte));

    always_comb begin
      if (rst_n && out_lane_track[lane]) begin
        track_after_entry : assert (track_in_q);
        track_same_piece :
        assert ((piece.bytes == track_bytes_q) && (piece.hold == track_hold_q)
            && (piece.tail == track_tail_q));
        track_chunk_last : assert (piece.chunk_last == track_last_q);
        track_fail_kept : assert (piece.fail || !track_fail_q);
        track_value_out : assert (piece.data[7:0] == expect_byte);
      end
    end
  end

  // Recombined block through the lane
  logic [BlockW-1:0] recomb_block_q;
  logic recomb_fail_q;
  logic [Lanes-1:0] recomb_out;
  logic [Lanes-1:0] recomb_any;

  always_ff @(posedge clk) begin
    if (cts_seq_recomb_valid && seq_cts_recomb_ready) begin
      recomb_block_q <= cts_seq_recomb_block;
      recomb_fail_q  <= cts_seq_recomb_fail;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_recomb
    assign recomb_any[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].recomb;
    assign recomb_out[lane] = recomb_any[lane] && !seq_cts_piece[lane].fail;

    always_comb begin
      if (rst_n && recomb_any[lane]) begin
        recomb_value_out :
        assert (seq_cts_piece[lane].fail
            || (seq_cts_piece[lane].data == (recomb_block_q ^ RecombMask)));
      end
    end
  end

  // Hard case: a held block ends a chunk, another context's chunk follows,
  // and the tail opens its own chunk. The pair's recombined block leaves after
  // that tail.
  logic [2:0] hard_step_q;
  logic [CtxW-1:0] hard_ctx_q;
  logic [IndexCountW-1:0] hard_index_q;
  logic hard_tail_out;

  always_comb begin
    hard_tail_out = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (out_lane_in_ctx[lane] && (out_lane_index[lane] == hard_index_q)
          && !seq_cts_piece[lane].fail) begin
        hard_tail_out = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_step_q  <= '0;
      hard_ctx_q   <= '0;
      hard_index_q <= '0;
    end else if ((hard_step_q == 3'd3) && hard_tail_out) begin
      hard_step_q <= 3'd4;
    end else if (group_fire && ing_seq_lane_valid[0]) begin
      if ((hard_step_q == 3'd0) && group_in_track_ctx && group_hold_waits
          && ing_seq_group.chunk_last) begin
        hard_step_q <= 3'd1;
        hard_ctx_q  <= ing_seq_group.ctx;
      end else if (hard_step_q == 3'd1) begin
        hard_step_q <= (group_known && (ing_seq_group.ctx != hard_ctx_q)) ? 3'd2 : 3'd0;
      end else if ((hard_step_q == 3'd2) && (ing_seq_group.ctx == hard_ctx_q)) begin
        hard_step_q  <= ing_seq_group.chunk_first ? 3'd3 : 3'd0;
        hard_index_q <= in_count_q;
      end
    end
  end

  // A failed piece of an idle group leaves between a held block and its
  // tail, and the pair's recombined block still leaves unfailed
  logic split_q;
  logic [CtxW-1:0] split_ctx_q;
  logic split_out;
  logic [CtxW-1:0] split_out_ctx;

  always_comb begin
    split_out = 1'b0;
    split_out_ctx = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].fail && !seq_cts_piece[lane].hold
          && !seq_cts_piece[lane].tail && !seq_cts_piece[lane].recomb
          && (int'(seq_cts_piece[lane].ctx) < NumCtx)
          && u_piece_contract.held_q[IndexW'(seq_cts_piece[lane].ctx)]) begin
        split_out = 1'b1;
        split_out_ctx = seq_cts_piece[lane].ctx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q     <= 1'b0;
      split_ctx_q <= '0;
    end else if (!split_q && split_out) begin
      split_q     <= 1'b1;
      split_ctx_q <= split_out_ctx;
    end
  end

  // Unfailed pieces on every lane in one cycle, and the tracked piece on the
  // last lane
  logic all_lanes_out;
  logic track_last_lane;
  logic track_out_ok;
  logic tail_out_ok;

  always_comb begin
    all_lanes_out = 1'b1;
    track_out_ok = 1'b0;
    tail_out_ok = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      track_out_ok = track_out_ok || (out_lane_track[lane] && !seq_cts_piece[lane].fail);
      all_lanes_out = all_lanes_out && seq_cts_valid[lane] && !seq_cts_piece[lane].fail;
      tail_out_ok = tail_out_ok
          || (out_lane_track[lane] && seq_cts_piece[lane].tail && !seq_cts_piece[lane].fail);
    end
    track_last_lane = out_lane_track[Lanes-1] && !seq_cts_piece[Lanes-1].fail;
  end

  always_comb begin
    if (rst_n) begin
      cover_piece_out : cover (track_out_ok);
      cover_tracked_hard :
      cover ((hard_step_q == 3'd4) && (hard_index_q == track_index)
          && recomb_out[0] && (out.ctx == hard_ctx_q));
      cover_tail_out : cover (tail_out_ok);
      cover_recomb_out : cover (recomb_out[0]);
      cover_hard : cover ((hard_step_q == 3'd4) && recomb_out[0] && (out.ctx == hard_ctx_q));
      cover_split_pair : cover (split_q && recomb_out[0] && (out.ctx == split_ctx_q));
      if (Lanes > 1) begin
        cover_all_lanes : cover (all_lanes_out);
        cover_track_last_lane : cover (track_last_lane);
      end
    end
  end

  // The helpers know the pipeline at one lane only
  if (Lanes == 1) begin : g_helpers
    // Helper assertions for k-induction. They tie the sequencer's pipeline,
    // oldest first (lane stages 1 and 0, stage 2, stage 1, the ingress skid),
    // to the shadow state of the harness and the contract.
    localparam int PieceW = $bits(piece_t);
    localparam int GroupW = $bits(group_t);

    typedef struct packed {
      logic                   valid;
      logic [CtxW-1:0]        ctx;
      logic                   recomb;
      logic                   hold;
      logic                   tail;
      logic                   fail;
      logic                   chunk_last;
      logic [PieceBytesW-1:0] bytes;
      logic                   between;
    } spot_t;

    logic [LaneLatency-1:0] lane_valid;
    lane_tag_t [LaneLatency-1:0] lane_tag;
    logic [LaneLatency-1:0][BlockW-1:0] lane_block;
    logic skid_valid;
    group_t skid_group;
    piece_t skid_piece;
    spot_t [LaneLatency+3:0] spot;
    int inflight;
    int track_inflight;

    always_comb begin
      for (int stage = 0; stage < LaneLatency; stage++) begin
        lane_valid[stage] = g_lane[0].u_lane.u_lane_ctl.valid_q[stage];
        {lane_tag[stage], lane_block[stage]} = g_lane[0].u_lane.u_lane_ctl.tag_q[stage];
      end
      skid_valid = dut.u_beat_skid.held_valid_q && dut.u_beat_skid.held_data_q[PieceW];
      skid_group = dut.u_beat_skid.held_data_q[PieceW+1+:GroupW];
      skid_piece = dut.u_beat_skid.held_data_q[PieceW-1:0];

      for (int stage = 0; stage < LaneLatency; stage++) begin
        spot[LaneLatency-1-stage].valid = lane_valid[stage] && !lane_tag[stage].tweak;
        spot[LaneLatency-1-stage].ctx = lane_tag[stage].ctx;
        spot[LaneLatency-1-stage].recomb = lane_tag[stage].recomb;
        spot[LaneLatency-1-stage].hold = lane_tag[stage].hold;
        spot[LaneLatency-1-stage].tail = lane_tag[stage].tail;
        spot[LaneLatency-1-stage].fail = lane_tag[stage].fail;
        spot[LaneLatency-1-stage].chunk_last = lane_tag[stage].chunk_last;
        spot[LaneLatency-1-stage].bytes = lane_tag[stage].bytes;
        spot[LaneLatency-1-stage].between = lane_tag[stage].fail;
      end
      spot[LaneLatency].valid = dut.s2_valid_q && dut.s2_q.lane_valid[0];
      spot[LaneLatency].ctx = dut.s2_q.ctx;
      spot[LaneLatency].recomb = 1'b0;
      spot[LaneLatency].hold = dut.s2_q.lane[0].hold;
      spot[LaneLatency].tail = dut.s2_q.lane[0].tail;
      spot[LaneLatency].fail = dut.s2_q.lane[0].fail;
      spot[LaneLatency].chunk_last = dut.s2_q.lane[0].chunk_last;
      spot[LaneLatency].bytes = dut.s2_q.lane[0].bytes;
      spot[LaneLatency].between = dut.s2_q.idle;
      spot[LaneLatency+1].valid = dut.s1_valid_q && dut.u_unit.s1_q.lane_valid[0];
      spot[LaneLatency+1].ctx = dut.u_unit.s1_q.group.ctx;
      spot[LaneLatency+1].recomb = 1'b0;
      spot[LaneLatency+1].hold = dut.u_unit.s1_q.piece[0].hold;
      spot[LaneLatency+1].tail = dut.u_unit.s1_q.piece[0].tail;
      // Stage 1 and the skid fail a short piece only later
      spot[LaneLatency+1].fail = 1'b1;
      spot[LaneLatency+1].chunk_last = dut.u_unit.s1_q.piece[0].out_last;
      spot[LaneLatency+1].bytes = dut.u_unit.s1_q.piece[0].bytes;
      spot[LaneLatency+1].between = dut.u_unit.s1_q.group.idle;
      spot[LaneLatency+2].valid = skid_valid;
      spot[LaneLatency+2].ctx = skid_group.ctx;
      spot[LaneLatency+2].recomb = 1'b0;
      spot[LaneLatency+2].hold = skid_piece.hold;
      spot[LaneLatency+2].tail = skid_piece.tail;
      spot[LaneLatency+2].fail = 1'b1;
      spot[LaneLatency+2].chunk_last = skid_piece.out_last;
      spot[LaneLatency+2].bytes = skid_piece.bytes;
      spot[LaneLatency+2].between = skid_group.idle;
      spot[LaneLatency+3].valid = out_valid;
      spot[LaneLatency+3].ctx = out.ctx;
      spot[LaneLatency+3].recomb = out.recomb;
      spot[LaneLatency+3].hold = out.hold;
      spot[LaneLatency+3].tail = out.tail;
      spot[LaneLatency+3].fail = out.fail;
      spot[LaneLatency+3].chunk_last = out.chunk_last;
      spot[LaneLatency+3].bytes = out.bytes;
      spot[LaneLatency+3].between = out.fail;

      inflight = 0;
      track_inflight = 0;
      for (int index = 0; index < LaneLatency + 4; index++) begin
        if (spot[index].valid && (index < LaneLatency + 2)) begin
          inflight = inflight + 1;
        end
        if (spot[index].valid && !spot[index].recomb && (spot[index].ctx == track_ctx)) begin
          track_inflight = track_inflight + 1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        credits_held : assert (int'(dut.credit_q) + inflight + int'(outstanding) == EgressDepth);
        credits_owed :
        assert (int'(outstanding) == int'(hold_credit_q) + int'(credit_owed)
            + int'(u_piece_contract.due_q) + int'(u_cm_contract.due_q) + int'(out_valid));
        cm_waits_with_tail : assert (u_cm_contract.waiting_q == u_piece_contract.due_q);
        cm_after_recomb_out : assert (u_cm_contract.due_q == u_piece_contract.recomb_q);
        pieces_counted : assert (int'(in_count_q) == int'(out_count_q) + track_inflight);
        for (int index = 0; index < LaneLatency + 3; index++) begin
          if (spot[index].valid) begin
            assert ((spot[index].bytes != '0) && (spot[index].bytes <= FullBytes));
            assert ((32'(spot[index].hold) + 32'(spot[index].tail) + 32'(spot[index].recomb)) <= 1);
            assert (!(spot[index].hold || spot[index].recomb) || (spot[index].bytes == FullBytes));
            assert (!spot[index].tail || (spot[index].bytes != FullBytes));
            assert (spot[index].tail || (spot[index].bytes == FullBytes) || spot[index].fail);
            assert (!(spot[index].hold || spot[index].recomb) || !spot[index].chunk_last);
          end
        end
        for (int index = 0; index < NumCtx; index++) begin
          logic held;
          held = u_piece_contract.held_q[index];
          for (int order = 0; order < LaneLatency + 4; order++) begin
            int at;
            at = (order == 0) ? LaneLatency + 3 : order - 1;
            if (spot[at].valid && !spot[at].recomb && (spot[at].ctx == CtxW'(index))) begin
              if (held) begin
                assert (spot[at].tail || (spot[at].between && !spot[at].hold));
              end else begin
                assert (!spot[at].tail);
              end
              held = spot[at].hold || (held && !spot[at].tail);
            end
          end
          assert (in_held_q[index] == held);
          assert (u_group_contract.hold_open_q[index] == in_held_q[index]);
        end
      end
    end


    // Stealing state: a tail in flight, then its offer, then the recombined
    // block in flight
    logic tail_in_lane;
    logic recomb_in_lane;
    logic piece_in_lane;
    logic [LaneLatency-1:0][BlockW-1:0] line_tweak;
    logic [LaneLatency-1:0] line_key_fail;

    always_comb begin
      tail_in_lane   = out_valid && out.tail;
      recomb_in_lane = out_valid && out.recomb;
      piece_in_lane  = 1'b0;
      for (int stage = 0; stage < LaneLatency; stage++) begin
        line_tweak[stage] = dut.u_exit.g_lane[0].line_tweak_q[stage];
        line_key_fail[stage] = dut.u_exit.g_lane[0].line_key_fail_q[stage];
        if (lane_valid[stage] && !lane_tag[stage].tweak) begin
          tail_in_lane   = tail_in_lane || lane_tag[stage].tail;
          recomb_in_lane = recomb_in_lane || lane_tag[stage].recomb;
          piece_in_lane  = piece_in_lane || !lane_tag[stage].recomb;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int stage = 0; stage < LaneLatency; stage++) begin
          assert (dut.u_exit.g_lane[0].line_valid_q[stage]
              == (lane_valid[stage] && !lane_tag[stage].tweak));
          if (lane_valid[stage] && !lane_tag[stage].tweak && lane_tag[stage].fail) begin
            assert (lane_block[stage] == '0);
          end
          if (lane_valid[stage] && !lane_tag[stage].tweak && (int'(lane_tag[stage].ctx) >= NumCtx)) begin
            assert (lane_tag[stage].fail && !lane_tag[stage].hold && !lane_tag[stage].tail
                && !lane_tag[stage].recomb);
          end
          if (lane_valid[stage] && !lane_tag[stage].tweak && lane_tag[stage].recomb) begin
            assert (u_piece_contract.due_q && (u_piece_contract.due_ctx_q == lane_tag[stage].ctx));
            assert (lane_tag[stage].fail || !recomb_fail_q);
            assert (lane_tag[stage].fail
                || ((lane_block[stage] ^ line_tweak[stage]) == recomb_block_q));
          end
          if (lane_valid[stage] && !lane_tag[stage].tweak && lane_tag[stage].tail) begin
            assert (dut.wait_q && (!u_piece_contract.due_q || recomb_in_lane)
                && (dut.side_ctx_q == lane_tag[stage].ctx));
          end
        end
        if (lane_valid[0] && !lane_tag[0].tweak && lane_tag[0].recomb) begin
          recomb_lane_gap : assert (!dut.lane_valid_q[0]);
        end
        if (LaneLatency > 1) begin
          if (lane_valid[LaneLatency-1] && !lane_tag[LaneLatency-1].tweak
              && lane_tag[LaneLatency-1].recomb) begin
            recomb_gap_behind : assert (!lane_valid[LaneLatency-2] || lane_tag[LaneLatency-2].tweak);
          end
        end
        for (int stage = 0; stage < LaneLatency; stage++) begin
          for (int younger = 0; younger < stage; younger++) begin
            if (lane_valid[stage] && !lane_tag[stage].tweak && lane_tag[stage].tail) begin
              assert (!lane_valid[younger] || lane_tag[younger].tweak);
            end
          end
        end
        if (out_valid && out.tail) begin
          tail_out_alone : assert (!piece_in_lane && !recomb_in_lane);
        end
        if (out_valid && out.tail) begin
          tail_out_waits :
          assert (dut.wait_q && !u_piece_contract.due_q && (dut.side_ctx_q == out.ctx));
        end
        if (u_piece_contract.due_q) begin
          due_clears_lanes :
          assert (!dut.wait_q || recomb_in_lane || (!piece_in_lane && !tail_in_lane));
          due_ctx_side : assert (recomb_in_lane || (dut.side_ctx_q == u_piece_contract.due_ctx_q));
          due_tail_ctx : assert (tail_ctx_q == u_piece_contract.due_ctx_q);
          due_ctx_known : assert (int'(u_piece_contract.due_ctx_q) < NumCtx);
          due_recomb_or_wait : assert (recomb_in_lane || dut.wait_q);
        end else begin
          not_due_no_recomb : assert (!recomb_in_lane);
        end
        if (dut.wait_q) begin
          wait_has_tail : assert (tail_in_lane || u_piece_contract.due_q);
          wait_ctx_known : assert (int'(dut.side_ctx_q) < NumCtx);
          wait_stops_issue : assert (!(dut.s2_valid_q && dut.issue_plan_q));
        end else begin
          no_wait_no_tail : assert (!tail_in_lane);
        end
        count_matches : assert (u_piece_contract.count_q[IndexW'(track_ctx)] == out_count_q);
        if (u_piece_contract.due_q) begin
          due_tail_bytes :
          assert ((u_piece_contract.tail_bytes_q == tail_bytes_q)
              && (tail_bytes_q != '0) && (tail_bytes_q != FullBytes));
          due_tail_fail :
          assert (!tail_fail_q || ((tail_data_q == '0) && (offer_due_q || recomb_fail_q)));
          if (tail_ctx_q == track_ctx) begin
            due_tail_index : assert (u_piece_contract.tail_index_q == out_count_q - 1'b1);
          end
          if ((tail_ctx_q == track_ctx) && (u_piece_contract.tail_index_q == track_index)
              && !tail_fail_q) begin
            due_tail_tracked : assert (tail_data_q[7:0] == track_value);
          end
          if ((tail_ctx_q == track_ctx) && !offer_due_q && !recomb_fail_q) begin
            due_offer_joined : assert (recomb_block_q == join_block);
          end
        end
        offer_due_waits : assert (!offer_due_q || (dut.wait_q && u_piece_contract.due_q));

        // Stealing unit contract against the harness
        offer_due_contract : assert (offer_due_q == recomb_waiting);
        offer_prev_contract :
        assert ((offer_prev_q == u_recomb_contract.stalled_q) && (!offer_prev_q
            || (offer_prev_block_q == {u_recomb_contract.stalled_fail_q,
                                       u_recomb_contract.stalled_block_q})));
        hold_credit_contract : assert (hold_credit_q == CountW'(u_recomb_contract.hold_prev_q));
        held_contract : assert (u_recomb_contract.u_parked.held_valid_q == u_piece_contract.held_q);
        if (u_piece_contract.held_q[IndexW'(track_ctx)]) begin
          held_track_contract :
          assert ((u_recomb_contract.u_parked.held_data_q[IndexW'(track_ctx)] == held_data_q)
              && (u_recomb_contract.u_parked.held_fail_q[IndexW'(track_ctx)] == held_fail_q));
        end
        if (offer_due_q) begin
          offer_fail_contract : assert (!tail_fail_q || u_recomb_contract.expect_fail_q);
          if (tail_ctx_q == track_ctx) begin
            offer_join_contract :
            assert (u_recomb_contract.expect_fail_q
                || (!held_fail_q && (u_recomb_contract.expect_block_q == join_block)));
          end
        end
        taken_contract :
        assert (recomb_taken == ((dut.u_steal.recomb_held_q && dut.u_steal.recomb_acked_q)
            || recomb_in_lane));
        taken_fail_contract :
        assert (!recomb_taken || (u_recomb_issue_contract.taken_fail_q == recomb_fail_q));
        if (dut.u_steal.recomb_held_q) begin
          held_waits : assert (dut.wait_q && u_piece_contract.due_q);
          held_fail_zero :
          assert (!dut.u_steal.recomb_cts_fail_q || (dut.u_steal.recomb_pre_q == '0));
          if (!dut.u_steal.recomb_acked_q) begin
            held_offer_open :
            assert (offer_due_q && offer_prev_q
                && (offer_prev_block_q[BlockW] == dut.u_steal.recomb_cts_fail_q)
                && (dut.u_steal.recomb_cts_fail_q || (dut.u_steal.recomb_pre_q
                == (offer_prev_block_q[BlockW-1:0] ^ dut.side_rec_q.tweak))));
          end else begin
            held_offer_taken :
            assert (!offer_due_q
                && (dut.u_steal.recomb_cts_fail_q == recomb_fail_q)
                && (dut.u_steal.recomb_cts_fail_q
                || (dut.u_steal.recomb_pre_q == (recomb_block_q ^ dut.side_rec_q.tweak))));
          end
        end else begin
          not_held_not_acked : assert (!dut.u_steal.recomb_acked_q);
          not_held_offer_due :
          assert (!(dut.wait_q && u_piece_contract.due_q) || recomb_in_lane || offer_due_q);
        end
      end
    end

    // Where the tracked piece is, oldest first: leaving, lane stages, stage 2,
    // stage 1, the skid
    logic [IndexCountW-1:0] track_ahead;

    assign track_ahead = track_index - out_count_q;

    always_comb begin
      int seen;
      seen = (out_valid && !out.recomb && (out.ctx == track_ctx)) ? 1 : 0;
      if (rst_n) begin
        for (int stage = LaneLatency - 1; stage >= 0; stage--) begin
          if (lane_valid[stage] && !lane_tag[stage].tweak && !lane_tag[stage].recomb
              && (lane_tag[stage].ctx == track_ctx)) begin
            if (seen == int'(track_ahead)) begin
              assert (track_in_q && (lane_tag[stage].bytes == track_bytes_q)
                  && (lane_tag[stage].hold == track_hold_q) && (lane_tag[stage].tail == track_tail_q)
                  && (lane_tag[stage].chunk_last == track_last_q)
                  && (lane_tag[stage].fail || !track_fail_q));
              if (lane_tag[stage].fail || lane_tag[stage].tail) begin
                assert (lane_block[stage] == '0);
              end else begin
                assert ((lane_block[stage][7:0] ^ line_tweak[stage][7:0]) == track_value);
              end
              if (lane_tag[stage].tail && !lane_tag[stage].fail && !line_key_fail[stage]) begin
                assert (dut.side_tail_q[7:0] == track_value);
              end
            end
            seen = seen + 1;
          end
        end
        if (dut.s2_valid_q && dut.s2_q.lane_valid[0] && (dut.s2_q.ctx == track_ctx)) begin
          if (seen == int'(track_ahead)) begin
            track_s2_piece :
            assert (track_in_q && (dut.s2_q.lane[0].bytes == track_bytes_q)
                && (dut.s2_q.lane[0].hold == track_hold_q) && (dut.s2_q.lane[0].tail == track_tail_q)
                && (dut.s2_q.lane[0].chunk_last == track_last_q)
                && (dut.s2_q.lane[0].fail || !track_fail_q));
            if (dut.s2_q.lane[0].fail || dut.s2_q.lane[0].tail) begin
              track_s2_zero : assert (dut.s2_q.lane[0].block == '0);
            end else begin
              track_s2_value :
              assert ((dut.s2_q.lane[0].block[7:0] ^ dut.s2_q.lane[0].tweak[7:0]) == track_value);
            end
            if (dut.s2_q.lane[0].tail && !dut.s2_q.lane[0].fail) begin
              track_s2_tail : assert (dut.s2_q.tail_block[7:0] == track_value);
            end
          end
          seen = seen + 1;
        end
        if (dut.s1_valid_q && dut.u_unit.s1_q.lane_valid[0]
            && (dut.u_unit.s1_q.group.ctx == track_ctx)) begin
          if (seen == int'(track_ahead)) begin
            track_s1_piece :
            assert (track_in_q && (dut.u_unit.s1_q.piece[0].bytes == track_bytes_q)
                && (dut.u_unit.s1_q.piece[0].hold == track_hold_q)
                && (dut.u_unit.s1_q.piece[0].tail == track_tail_q)
                && (dut.u_unit.s1_q.piece[0].out_last == track_last_q)
                && (dut.u_unit.s1_q.piece[0].data[7:0] == track_value)
                && (dut.u_unit.s1_q.piece[0].fail || dut.u_unit.s1_q.group.fail
                || dut.u_unit.s1_q.group.idle || !track_fail_q));
          end
          seen = seen + 1;
        end
        if (skid_valid && (skid_group.ctx == track_ctx)) begin
          if (seen == int'(track_ahead)) begin
            track_skid_piece :
            assert (track_in_q && (skid_piece.bytes == track_bytes_q)
                && (skid_piece.hold == track_hold_q) && (skid_piece.tail == track_tail_q)
                && (skid_piece.out_last == track_last_q) && (skid_piece.data[7:0] == track_value)
                && (skid_piece.fail || skid_group.fail || skid_group.idle || !track_fail_q));
          end
        end
      end
    end


    // Lane requests planned a cycle ahead agree with stage 2 and the steal side
    always_comb begin
      if (rst_n) begin
        plan_lane :
        assert (dut.lane_valid_q[0]
            == ((dut.issue_plan_q && dut.s2_q.lane_valid[0]) || dut.u_steal.recomb_plan_q));
        plan_stage : assert (!dut.issue_plan_q || dut.s2_valid_q);
        stage_fail_zero :
        assert (!(dut.s2_valid_q && dut.s2_q.lane[0].fail) || (dut.s2_q.lane[0].block == '0));
        if (dut.u_beat_skid.held_valid_q && (int'(skid_group.ctx) >= NumCtx)) begin
          skid_unknown_idle :
          assert (skid_group.idle
              && !(dut.u_beat_skid.held_data_q[PieceW] && (skid_piece.hold || skid_piece.tail)));
        end
        if (dut.s1_valid_q && (int'(dut.u_unit.s1_q.group.ctx) >= NumCtx)) begin
          s1_unknown_idle :
          assert (dut.u_unit.s1_q.group.idle && !(dut.u_unit.s1_q.lane_valid[0]
              && (dut.u_unit.s1_q.piece[0].hold || dut.u_unit.s1_q.piece[0].tail)));
        end
        if (dut.s2_valid_q && (int'(dut.s2_q.ctx) >= NumCtx)) begin
          s2_unknown_idle :
          assert (dut.s2_q.idle && (!dut.s2_q.lane_valid[0]
              || (dut.s2_q.lane[0].fail && !dut.s2_q.lane[0].hold && !dut.s2_q.lane[0].tail)));
        end
        if (dut.u_beat_skid.held_valid_q && skid_group.idle) begin
          skid_idle_no_pair :
          assert (!(dut.u_beat_skid.held_data_q[PieceW] && (skid_piece.hold || skid_piece.tail)));
        end
        if (dut.s1_valid_q && dut.u_unit.s1_q.group.idle) begin
          s1_idle_no_pair :
          assert (!(dut.u_unit.s1_q.lane_valid[0]
              && (dut.u_unit.s1_q.piece[0].hold || dut.u_unit.s1_q.piece[0].tail)));
        end
        if (dut.s2_valid_q && dut.s2_q.idle) begin
          s2_idle_fails :
          assert (!dut.s2_q.lane_valid[0]
              || (dut.s2_q.lane[0].fail && !dut.s2_q.lane[0].hold && !dut.s2_q.lane[0].tail));
        end
        stage_tail :
        assert (!dut.s2_valid_q
            || (dut.s2_q.has_tail == (dut.s2_q.lane_valid[0] && dut.s2_q.lane[0].tail)));
        plan_one : assert (!(dut.issue_plan_q && dut.u_steal.recomb_plan_q));
        plan_recomb : assert (!dut.u_steal.recomb_plan_q || dut.u_steal.recomb_held_q);
        if (dut.u_steal.recomb_plan_q) begin
          request_recomb :
          assert ((dut.lane0_req_q.block == dut.u_steal.recomb_pre_q)
              && dut.lane0_req_q.tag.recomb && !dut.lane0_req_q.tag.tweak
              && (dut.lane0_req_q.tag.ctx == dut.side_ctx_q)
              && (dut.lane0_req_q.tag.fail == dut.u_steal.recomb_cts_fail_q)
              && (dut.lane0_req_q.tag.bytes == FullBytes) && !dut.lane0_req_q.tag.hold
              && !dut.lane0_req_q.tag.tail && !dut.lane0_req_q.tag.chunk_last);
        end else if (dut.s2_valid_q) begin
          request_stage :
          assert ((dut.lane0_req_q.block == dut.s2_q.lane[0].block)
              && !dut.lane0_req_q.tag.recomb && !dut.lane0_req_q.tag.tweak
              && (dut.lane0_req_q.tag.ctx == dut.s2_q.ctx)
              && (dut.lane0_req_q.tag.fail == dut.s2_q.lane[0].fail)
              && (dut.lane0_req_q.tag.bytes == dut.s2_q.lane[0].bytes)
              && (dut.lane0_req_q.tag.hold == dut.s2_q.lane[0].hold)
              && (dut.lane0_req_q.tag.tail == dut.s2_q.lane[0].tail)
              && (dut.lane0_req_q.tag.chunk_last == dut.s2_q.lane[0].chunk_last));
        end
      end
    end
  end

endmodule
