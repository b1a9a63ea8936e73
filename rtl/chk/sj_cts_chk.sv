// Checks for sj_cts
module sj_cts_chk
  import sj_pkg::*;
#(
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic       [ Lanes-1:0] seq_cts_valid,
    input seq_piece_t [ Lanes-1:0] seq_cts_piece,
    input logic                    cts_seq_recomb_valid,
    input logic                    seq_cts_recomb_ready,
    input logic       [BlockW-1:0] cts_seq_recomb_block,
    input logic                    cts_seq_recomb_fail,
    input logic                    cts_seq_credit,
    input logic                    cts_eg_valid,
    input out_piece_t              cts_eg_piece,
    input logic                    hold_fire,
    input logic       [  CtxW-1:0] hold_ctx,
    input logic                    tail_fire,
    input logic       [  CtxW-1:0] tail_ctx,
    input logic                    recomb_fire,
    input logic                    read_q,
    input logic                    front_valid_q,
    input logic                    front_send_q,
    input logic       [  CtxW-1:0] front_ctx_q,
    input logic       [NumCtx-1:0] held_q
);

  logic busy;

  assign busy = read_q || cts_seq_recomb_valid || front_valid_q || front_send_q;

  // Recombined block offer
  recomb_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cts_seq_recomb_valid && !seq_cts_recomb_ready |=> cts_seq_recomb_valid
        && $stable(
      cts_seq_recomb_block
  ) && $stable(
      cts_seq_recomb_fail
  ));

  recomb_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cts_recomb_ready |-> cts_seq_recomb_valid);

  // One stealing pair in flight per direction
  one_tail_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tail_fire |-> !busy);

  recomb_finds_front :
  assert property (@(posedge clk) disable iff (!rst_n)
    recomb_fire |-> front_valid_q && !cts_seq_recomb_valid && !read_q
        && (seq_cts_piece[0].ctx == front_ctx_q));

  // A context parks one held block at a time
  hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold_fire |-> !held_q[hold_ctx[IndexW-1:0]]);

  // Held block credits. The credit is one bit wide and comes back the cycle
  // after the block is parked, so a group may park only one block. The
  // sequencer then sees one credit fewer for a cycle, which only delays its
  // own sends and never lets it overrun egress.
  logic [Lanes-1:0] hold_lanes;
  logic hold_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_hold_lane
    assign hold_lanes[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].hold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_fire;
    end
  end

  one_hold_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_lanes));

  credit_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cts_seq_credit == hold_q);

  // C_m leaves on its own cycle in the small build
  if (Lanes == 1) begin : g_small
    front_cycle_free :
    assert property (@(posedge clk) disable iff (!rst_n) front_send_q |-> !seq_cts_valid[0]);
  end

  failed_front_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    cts_eg_valid && cts_eg_piece.fail |-> cts_eg_piece.data == '0);

endmodule

bind sj_cts sj_cts_chk #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_cts_chk (.*);
