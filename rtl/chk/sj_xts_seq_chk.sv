// Checks for sj_xts_seq
/* verilator lint_off SYNCASYNCNET */
module sj_xts_seq_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter bit TweakSlot = 1'b0,
    localparam int CreditW = $clog2(Lanes + 1),
    localparam int CreditCountW = $clog2(EgressDepth + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      live_q,
    input logic                                      seq_ing_ready,
    input logic                                      beat_valid,
    input group_t                                    take_group,
    input logic                                      accept,
    input logic       [     CreditW-1:0]             piece_count,
    input logic                                      seq_twk_tq_ready,
    input logic                                      entry_valid,
    input logic                                      entry_take,
    input tweak_ent_t                                entry_head,
    input logic                                      seq_twk_init_ready,
    input logic                                      write_back_now,
    input logic                                      rec_wr_ready,
    input logic       [CreditCountW-1:0]             credit_q,
    input logic       [     CreditW-1:0]             eg_seq_credit,
    input logic                                      cts_seq_credit,
    input logic                                      recomb_take,
    input logic                                      recomb_piece_fail,
    input logic                                      recomb_held,
    input logic                                      cts_seq_recomb_valid,
    input logic                                      seq_cts_recomb_ready,
    input logic                                      wait_q,
    input logic                                      tail_issue,
    input logic       [       SlotW-1:0]             recomb_slot,
    input logic                                      seq_km_rd,
    input logic       [       SlotW-1:0]             seq_km_slot,
    input logic                                      issue_key_need,
    input logic                                      issue_key_wait,
    input logic                                      issue_plan_q,
    input logic                                      s2_valid_q,
    input logic                                      recomb_fail_q,
    input logic                                      recomb_plan,
    input logic                                      km_from_copy_q,
    input logic       [       SlotW-1:0]             slot_copy_rd,
    input logic       [       SlotW-1:0]             rec_rd_slot,
    input logic       [       SlotW-1:0]             issue_slot,
    input logic       [       Lanes-1:0]             issue_valid,
    input logic       [       Lanes-1:0]             lane_in_valid,
    input logic       [       Lanes-1:0][BlockW-1:0] lane_in_block,
    input lane_tag_t  [       Lanes-1:0]             lane_in_tag,
    input logic                                      twk_seq_lane_valid,
    input logic                                      twk_seq_bubble,
    input logic       [       Lanes-1:0]             seq_cts_valid,
    input seq_piece_t [       Lanes-1:0]             seq_cts_piece
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  // Nothing is taken before the first cycle out of reset
  quiet_until_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    !live_q |-> !seq_ing_ready && !seq_twk_tq_ready && !seq_twk_init_ready);

  // Tweak queue entries, taken from the skid with their groups
  take_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> beat_valid);

  entry_only_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take == (accept && take_group.tq_pop));

  entry_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take |-> entry_valid);

  entry_matches_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_take |-> (entry_head.ctx == take_group.ctx) && (entry_head.unit == take_group.unit));

  // Credits
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_q) <= EgressDepth);

  credit_covers_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> credit_q >= CreditCountW'(piece_count));

  credit_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(credit_q) + int'(eg_seq_credit) + int'(cts_seq_credit) - (accept ? int'(piece_count) : 0)
        - (recomb_take ? 1 : 0) <= EgressDepth);

  recomb_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    recomb_take |-> (credit_q != '0) && (!accept || credit_q > CreditCountW'(piece_count)));

  // Stealing: one tail at a time, and its recombined block issues alone
  recomb_only_after_tail :
  assert property (@(posedge clk) disable iff (!rst_n) cts_seq_recomb_valid |-> wait_q);

  recomb_held_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) recomb_held |-> wait_q);

  recomb_ready_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cts_recomb_ready |-> recomb_held);

  recomb_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cts_recomb_ready |=> !seq_cts_recomb_ready);

  recomb_take_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) recomb_take |-> recomb_held);

  no_tail_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q |-> !tail_issue);

  nothing_issues_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q |-> issue_valid == '0);

  recomb_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    recomb_take |-> (issue_valid == '0) && (!TweakSlot || !twk_seq_lane_valid));

  if (Lanes == 1) begin : g_recomb_gap
    cycle_after_recomb_free :
    assert property (@(posedge clk) disable iff (!rst_n) recomb_take |=> issue_valid == '0);
  end

  recomb_key_read_before :
  assert property (@(posedge clk) disable iff (!rst_n) recomb_take && !recomb_piece_fail |-> $past(
      seq_km_rd
  ) && ($past(
      seq_km_slot
  ) == recomb_slot));

  // Record write port
  write_back_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_back_now |-> rec_wr_ready && !seq_twk_init_ready);

  // The key of an issued group was read in the cycle before, for its slot
  key_read_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue_valid != '0) && issue_key_need |->
        $past(
      seq_km_rd
  ) && ($past(
      seq_km_slot
  ) == issue_slot));

  // Plans made a cycle ahead agree with the state they were made for
  logic last_read_q;
  logic [SlotW-1:0] last_slot_q;
  logic last_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_q <= 1'b0;
      last_take_q <= 1'b0;
    end else begin
      last_read_q <= seq_km_rd;
      last_take_q <= recomb_take;
    end
  end

  always_ff @(posedge clk) begin
    last_slot_q <= seq_km_slot;
  end

  // The slot that a write port bubble made room for is left to the tweak
  // encryption
  logic [IngressIssueCycles:0] bubble_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q <= '0;
    end else begin
      bubble_q <= {bubble_q[IngressIssueCycles-1:0], TweakSlot && twk_seq_bubble};
    end
  end

  issue_plan_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_plan_q == (s2_valid_q && !wait_q && !recomb_fail_q && !((Lanes == 1) && last_take_q)
        && !bubble_q[IngressIssueCycles]
        && ((last_read_q && (last_slot_q == issue_slot)) || !issue_key_wait)));

  recomb_plan_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    recomb_plan == (recomb_held && (credit_q != '0) && last_read_q && (last_slot_q == recomb_slot)));

  key_need_waits :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && issue_key_need |-> issue_key_wait);

  slot_copy_matches_record :
  assert property (@(posedge clk) disable iff (!rst_n) km_from_copy_q |-> slot_copy_rd == rec_rd_slot);

  // Lane requests
  if (TweakSlot) begin : g_slot_priority
    one_input_per_lane :
    assert property (@(posedge clk) disable iff (!rst_n) twk_seq_lane_valid |-> !issue_valid[0]);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_request
    request_issues :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[lane] |-> lane_in_valid[lane] && !lane_in_tag[lane].recomb);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    short_piece_fails :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_in_valid[lane] && !lane_in_tag[lane].tweak && !lane_in_tag[lane].tail
          && (lane_in_tag[lane].bytes != FullBytes) |-> lane_in_tag[lane].fail);

    tail_marker_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_in_valid[lane] && lane_in_tag[lane].tail |-> lane_in_block[lane] == '0);

    // A key check failure is found as the piece issues and applied at the
    // lane output, so only failures known before issue zero the block here
    failed_piece_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_in_valid[lane] && lane_in_tag[lane].fail |-> lane_in_block[lane] == '0);

    short_output_fails :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_cts_valid[lane] && !seq_cts_piece[lane].tail && (seq_cts_piece[lane].bytes != FullBytes)
          |-> seq_cts_piece[lane].fail);

    failed_output_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_cts_valid[lane] && seq_cts_piece[lane].fail |-> seq_cts_piece[lane].data == '0);

    held_block_not_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_cts_valid[lane] && seq_cts_piece[lane].hold |-> !seq_cts_piece[lane].chunk_last);

    if (lane > 0) begin : g_fill
      lanes_fill_from_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        seq_cts_valid[lane] |-> seq_cts_valid[lane-1]);

      // Only a held block may follow the chunk's last piece that reaches egress
      chunk_last_on_last_piece :
      assert property (@(posedge clk) disable iff (!rst_n)
        seq_cts_valid[lane] && !seq_cts_piece[lane].hold |-> !seq_cts_piece[lane-1].chunk_last);

      recomb_on_lane_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        seq_cts_valid[0] && seq_cts_piece[0].recomb |-> !seq_cts_valid[lane]);
    end
  end

endmodule

bind sj_xts_seq sj_xts_seq_chk #(
    .Lanes    (Lanes),
    .TweakSlot(TweakSlot)
) u_xts_seq_chk (
    .take_group       (beat.group),
    .recomb_held      (u_steal.recomb_held_q),
    .recomb_plan      (u_steal.recomb_plan_q),
    .recomb_piece_fail(u_steal.recomb_cts_fail_q),
    .issue_key_need   (s2_q.key_need),
    .issue_key_wait   (s2_q.key_wait),
    .write_back_now   (u_unit.write_back_now),
    .rec_wr_ready     (u_unit.rec_wr_ready),
    .rec_rd_slot      (u_unit.rec_rd_data.slot),
    .issue_slot       (s2_q.slot),
    .recomb_slot      (side_rec_q.slot),
    .lane_in_valid    (seq_lane_valid),
    .lane_in_block    (seq_lane_block),
    .lane_in_tag      (seq_lane_tag),
    .*
);
