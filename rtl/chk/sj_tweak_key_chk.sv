// K_T clearing check for the lane key register of sj_tweak_gen
module sj_tweak_key_chk
  import sj_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            lane_valid_q,
    input logic [KeyW-1:0] lane_key_q
);

  // verilog_format: off
  idle_lane_key_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_valid_q |-> lane_key_q == '0);
  // verilog_format: on

endmodule

bind sj_tweak_gen sj_tweak_key_chk u_tweak_key_chk (.*);
