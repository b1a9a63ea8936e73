// Formal harness of one direction's sequencer with its lane and cut cipher
module sj_xts_seq_fv
  import sj_pkg::*;
  import sj_fv_pkg::*;
#(
    parameter bit Decrypt = 1'b0,
    localparam int Lanes = 1,
    localparam int NumCtx = 4,
    localparam int NumNs = 2,
    localparam int IndexW = $clog2(NumCtx),
    localparam int PlaceW = 8,
    localparam int CreditW = $clog2(Lanes + 1),
    localparam int CountW = 5
) (
    input logic clk,
    input logic rst_n,

    // Piece groups, data aside
    input logic                         ing_seq_valid,
    input group_t                       ing_seq_group,
    input logic       [      Lanes-1:0] ing_seq_lane_valid,
    input logic       [PieceBytesW-1:0] piece_bytes,
    input logic                         piece_fail,
    input logic                         piece_hold,
    input logic                         piece_tail,
    input logic                         piece_out_last,

    // Units outside the data path
    input logic                               twk_seq_tq_valid,
    input tweak_ent_t                         twk_seq_tq,
    input logic                               twk_seq_init_valid,
    input logic       [           CtxW-1:0]   twk_seq_init_ctx,
    input tweak_rec_t                         twk_seq_init_rec,
    input key_rsp_t                           km_seq_key,
    input logic       [          NumNs-1:0]   scope_seq_enable,
    input logic       [          NumNs-1:0][EpochW-1:0] scope_seq_epoch,
    input logic                               twk_seq_lane_valid,
    input logic       [         BlockW-1:0]   twk_seq_lane_block,

    // Stealing unit and egress
    input logic                     cts_seq_recomb_valid,
    input logic        [BlockW-1:0] cts_seq_recomb_block,
    input logic                     cts_seq_recomb_fail,
    input logic                     cts_seq_credit,
    input logic        [CreditW-1:0] eg_seq_credit,

    // Tracked byte
    input logic [  CtxW-1:0] track_ctx,
    input logic [PlaceW-1:0] track_place,
    input logic [       7:0] track_value
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  // Design under test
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
      .TweakSlot(!Decrypt)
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
      .twk_seq_lane_valid  (!Decrypt && twk_seq_lane_valid),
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
      .TweakSlot(!Decrypt)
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

  sj_aes_lane #(
      .TagW   (LaneTagW),
      .Decrypt(Decrypt)
  ) u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_in_valid[0]),
      .in_block (lane_in_block[0]),
      .in_key   (lane_in_key[0]),
      .in_key256(lane_in_key256[0]),
      .in_tag   (lane_in_tag[0]),
      .out_valid(lane_seq_valid[0]),
      .out_block(lane_seq_block[0]),
      .out_tag  (lane_seq_tag[0])
  );

  // Contracts the sequencer drives
  logic [Lanes-1:0][PlaceW-1:0] piece_place;
  logic [Lanes-1:0] piece_held;
  logic [$clog2(EgressDepth + 1)+1:0] outstanding;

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
      .Lanes  (Lanes),
      .NumCtx (NumCtx),
      .Decrypt(Decrypt),
      .PlaceW (PlaceW)
  ) u_piece_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_cts_valid (seq_cts_valid),
      .seq_cts_piece (seq_cts_piece),
      .eg_seq_credit (eg_seq_credit),
      .cts_seq_credit(cts_seq_credit),
      .track_valid   (1'b1),
      .track_ctx     (track_ctx),
      .track_place   (track_place),
      .track_plain   (track_value),
      .piece_place   (piece_place),
      .piece_held    (piece_held),
      .outstanding   (outstanding)
  );

  // Tracked byte, fixed from the start
  logic [CtxW+PlaceW+7:0] track_prev_q;

  always_ff @(posedge clk) begin
    track_prev_q <= {track_ctx, track_place, track_value};
  end

  always_comb begin
    assume (int'(track_ctx) < NumCtx);
    assume (track_value != 8'd0);
    if (!start_q) begin
      assume (track_prev_q == {track_ctx, track_place, track_value});
    end
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !start_q);
  end

  // Group input. Every byte is zero but the tracked one.
  logic group_fire;
  logic in_chunk_q;
  logic [CtxW-1:0] chunk_ctx_q;
  logic [NumCtx-1:0] in_held_q;
  logic [NumCtx-1:0][PlaceW-1:0] in_place_q;
  logic [IndexW-1:0] group_index;
  logic [PlaceW-1:0] group_place;
  logic [PlaceW-1:0] group_offset;
  logic group_known;
  logic group_has_track;

  assign group_fire = ing_seq_valid && seq_ing_ready;
  assign group_index = IndexW'(ing_seq_group.ctx);
  assign group_known = int'(ing_seq_group.ctx) < NumCtx;
  assign group_place = in_place_q[group_index];
  assign group_offset = track_place - group_place;
  assign group_has_track = ing_seq_lane_valid[0] && (ing_seq_group.ctx == track_ctx)
      && (group_offset < PlaceW'(piece_bytes));

  always_comb begin
    ing_seq_piece[0] = '0;
    ing_seq_piece[0].bytes = piece_bytes;
    ing_seq_piece[0].fail = piece_fail;
    ing_seq_piece[0].hold = piece_hold;
    ing_seq_piece[0].tail = piece_tail;
    ing_seq_piece[0].out_last = piece_out_last;
    for (int index = 0; index < BlockW / 8; index++) begin
      if (group_has_track && (group_offset[3:0] == 4'(index))) begin
        ing_seq_piece[0].data[8*index+:8] = track_value;
      end
    end
  end

  // Piece group contract, held here until the ingress checker is there
  always_comb begin
    if (ing_seq_valid) begin
      assume (group_known || ing_seq_group.idle);
      assume (ing_seq_group.chunk_first == !in_chunk_q);
      assume (!in_chunk_q || (ing_seq_group.ctx == chunk_ctx_q));
      assume (ing_seq_lane_valid[0] || !(ing_seq_group.tq_pop || ing_seq_group.unit_begin));
      if (ing_seq_lane_valid[0]) begin
        assume (piece_bytes != '0);
        assume (piece_bytes <= FullBytes);
        assume (!(piece_hold && piece_tail));
        assume (!piece_hold || (piece_bytes == FullBytes));
        assume (!piece_tail || (piece_bytes != FullBytes));
        assume (!piece_hold || !piece_out_last);
        assume (!ing_seq_group.idle || !(piece_hold || piece_tail));
        assume (piece_tail == (group_known && in_held_q[group_index]));
        assume (int'(group_place) + int'(piece_bytes) < (1 << PlaceW));
      end else begin
        assume (!(piece_hold || piece_tail || piece_out_last));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q <= 1'b0;
      chunk_ctx_q <= '0;
      in_held_q <= '0;
      in_place_q <= '0;
    end else if (group_fire) begin
      in_chunk_q <= !ing_seq_group.chunk_last;
      chunk_ctx_q <= ing_seq_group.ctx;
      if (ing_seq_lane_valid[0] && group_known) begin
        in_held_q[group_index] <= piece_hold;
        in_place_q[group_index] <= group_place + PlaceW'(piece_bytes);
      end
    end
  end

  // Tweak queue, record initialisation and keys are free, with every tweak
  // zero. The cut cipher cancels a tweak anyway.
  always_comb begin
    assume (twk_seq_tq.tweak == '0);
    assume (twk_seq_init_rec.tweak == '0);
    assume (int'(twk_seq_init_ctx) < NumCtx);
  end

  // Stealing unit: one offer per tail, held until taken, joining the tail's
  // bytes with the rest of the tracked context's held block; one held-block
  // credit per held block
  logic offer_due_q;
  logic offer_prev_q;
  logic [BlockW:0] offer_prev_block_q;
  logic [CtxW-1:0] tail_ctx_q;
  logic [BlockW-1:0] tail_data_q;
  logic [PieceBytesW-1:0] tail_bytes_q;
  logic [BlockW-1:0] held_data_q;
  logic [BlockW-1:0] join_block;
  logic [CountW-1:0] hold_credit_q;
  logic [CountW-1:0] eg_credit_q;
  logic [CountW-1:0] eg_sent;
  logic [CountW-1:0] hold_sent;

  always_comb begin
    for (int index = 0; index < BlockW / 8; index++) begin
      join_block[8*index+:8] = (PieceBytesW'(index) < tail_bytes_q) ? tail_data_q[8*index+:8]
          : held_data_q[8*index+:8];
    end
  end

  always_comb begin
    if (cts_seq_recomb_valid) begin
      assume (offer_due_q);
      assume (cts_seq_recomb_fail || (tail_ctx_q != track_ctx)
          || (cts_seq_recomb_block == join_block));
    end
    if (offer_prev_q) begin
      assume (cts_seq_recomb_valid);
      assume ({cts_seq_recomb_fail, cts_seq_recomb_block} == offer_prev_block_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_due_q  <= 1'b0;
      offer_prev_q <= 1'b0;
    end else begin
      if (seq_cts_valid[0] && seq_cts_piece[0].tail) begin
        offer_due_q <= 1'b1;
      end else if (cts_seq_recomb_valid && seq_cts_recomb_ready) begin
        offer_due_q <= 1'b0;
      end
      offer_prev_q <= cts_seq_recomb_valid && !seq_cts_recomb_ready;
    end
  end

  always_ff @(posedge clk) begin
    offer_prev_block_q <= {cts_seq_recomb_fail, cts_seq_recomb_block};
    if (seq_cts_valid[0] && seq_cts_piece[0].tail) begin
      tail_ctx_q   <= seq_cts_piece[0].ctx;
      tail_data_q  <= seq_cts_piece[0].data;
      tail_bytes_q <= seq_cts_piece[0].bytes;
    end
    if (seq_cts_valid[0] && seq_cts_piece[0].hold && (seq_cts_piece[0].ctx == track_ctx)) begin
      held_data_q <= seq_cts_piece[0].data;
    end
  end

  // Credits come back only for pieces out: the held block's from the stealing
  // unit, every other piece's (a tail's for its C_m) from egress
  assign hold_sent = CountW'(seq_cts_valid[0] && seq_cts_piece[0].hold);
  assign eg_sent = CountW'(seq_cts_valid[0] && !seq_cts_piece[0].hold);

  always_comb begin
    assume (!cts_seq_credit || (hold_credit_q != '0));
    assume (CountW'(eg_seq_credit) <= eg_credit_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_credit_q <= '0;
      eg_credit_q   <= '0;
    end else begin
      hold_credit_q <= hold_credit_q + hold_sent - CountW'(cts_seq_credit);
      eg_credit_q   <= eg_credit_q + eg_sent - CountW'(eg_seq_credit);
    end
  end

  // The tracked byte's piece as it went in
  logic track_in_q;
  logic track_out_q;
  logic [PlaceW-1:0] track_start_q;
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
      track_start_q <= group_place;
      track_bytes_q <= piece_bytes;
      track_hold_q  <= piece_hold;
      track_tail_q  <= piece_tail;
      track_last_q  <= piece_out_last;
      track_fail_q  <= piece_fail || ing_seq_group.fail || ing_seq_group.idle;
    end
  end

  // And as it leaves
  seq_piece_t out;
  logic out_valid;
  logic [PlaceW-1:0] out_offset;
  logic out_has_track;
  logic [7:0] out_byte;
  logic [7:0] out_expect;

  assign out = seq_cts_piece[0];
  assign out_valid = seq_cts_valid[0];
  assign out_offset = track_place - piece_place[0];
  assign out_has_track = out_valid && !out.recomb && (out.ctx == track_ctx)
      && (out_offset < PlaceW'(out.bytes));
  always_comb begin
    out_byte = '0;
    for (int index = 0; index < BlockW / 8; index++) begin
      if (out_offset[3:0] == 4'(index)) begin
        out_byte = out.data[8*index+:8];
      end
    end
  end
  assign out_expect = out.fail ? 8'd0 : (out.tail ? track_value : (track_value ^ MaskByte));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_out_q <= 1'b0;
    end else if (out_has_track) begin
      track_out_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && out_has_track) begin
      track_once : assert (!track_out_q);
      track_after_entry : assert (track_in_q);
      track_same_piece : assert ((piece_place[0] == track_start_q) && (out.bytes == track_bytes_q)
          && (out.hold == track_hold_q) && (out.tail == track_tail_q));
      track_chunk_last : assert (out.chunk_last == track_last_q);
      track_fail_kept : assert (out.fail || !track_fail_q);
      track_value_out : assert (out_byte == out_expect);
    end
  end

  // Recombined block through the lane
  logic [BlockW-1:0] recomb_block_q;
  logic recomb_fail_q;

  always_ff @(posedge clk) begin
    if (cts_seq_recomb_valid && seq_cts_recomb_ready) begin
      recomb_block_q <= cts_seq_recomb_block;
      recomb_fail_q  <= cts_seq_recomb_fail;
    end
  end

  always_comb begin
    if (rst_n && out_valid && out.recomb) begin
      recomb_fail_kept : assert (out.fail || !recomb_fail_q);
      recomb_value_out : assert (out.fail || (out.data == (recomb_block_q ^ RecombMask)));
    end
  end

  // Hard case: a held block ends a chunk, another context's chunk follows,
  // and the tail opens its own chunk. The pair's recombined block leaves after
  // that tail.
  logic [2:0] hard_step_q;
  logic [CtxW-1:0] hard_ctx_q;
  logic [PlaceW-1:0] hard_place_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_step_q  <= '0;
      hard_ctx_q   <= '0;
      hard_place_q <= '0;
    end else if ((hard_step_q == 3'd3) && out_valid && out.tail && (out.ctx == hard_ctx_q)
        && (piece_place[0] == hard_place_q)) begin
      hard_step_q <= 3'd4;
    end else if (group_fire && ing_seq_lane_valid[0]) begin
      if ((hard_step_q == 3'd0) && piece_hold && ing_seq_group.chunk_last) begin
        hard_step_q <= 3'd1;
        hard_ctx_q  <= ing_seq_group.ctx;
      end else if (hard_step_q == 3'd1) begin
        hard_step_q <= (ing_seq_group.ctx != hard_ctx_q) ? 3'd2 : 3'd0;
      end else if ((hard_step_q == 3'd2) && (ing_seq_group.ctx == hard_ctx_q)) begin
        hard_step_q  <= ing_seq_group.chunk_first ? 3'd3 : 3'd0;
        hard_place_q <= group_place;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_piece_out : cover (out_has_track && !out.fail);
      cover_tail_out : cover (out_has_track && out.tail && !out.fail);
      cover_recomb_out : cover (out_valid && out.recomb && !out.fail);
      cover_hard : cover ((hard_step_q == 3'd4) && out_valid && out.recomb && !out.fail
          && (out.ctx == hard_ctx_q));
    end
  end

endmodule
