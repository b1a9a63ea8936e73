// Sequencer cover points: a group held for credits, and reset with a group inside
module sj_cover_ctrl_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic ing_seq_valid,
    input logic credit_ok,
    input logic s1_valid_q,
    input logic s2_valid_q,
    input logic wait_q
);

  // Egress backpressure has taken every credit
  seq_out_of_credits :
  cover property (@(posedge clk) disable iff (!rst_n) ing_seq_valid && !credit_ok);

  // Sampled in the last cycle before reset, so not disabled by it
  reset_seq_holds :
  cover property (@(posedge clk) rst_n && (s1_valid_q || s2_valid_q || wait_q) ##1 !rst_n);

endmodule

bind sj_xts_seq sj_cover_ctrl_seq_chk u_cover_ctrl_seq_chk (.*);
