// Reset with a block inside a cipher lane
module sj_cover_ctrl_lane_chk #(
    parameter int Depth = 28
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Depth-1:0] valid_q
);

  // Sampled in the last cycle before reset, so not disabled by it
  reset_lane_holds :
  cover property (@(posedge clk) rst_n && (valid_q != '0) ##1 !rst_n);

endmodule

bind sj_lane_ctl sj_cover_ctrl_lane_chk #(.Depth(Depth)) u_cover_ctrl_lane_chk (.*);
