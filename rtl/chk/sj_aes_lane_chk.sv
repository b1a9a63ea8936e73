// Latency checks for sj_aes_lane at its ports
module sj_aes_lane_chk
  import sj_pkg::*;
#(
    parameter  int TagW   = 8,
    localparam int CountW = $clog2(LaneLatency + 1)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic [TagW-1:0] in_tag,
    input logic            out_valid,
    input logic [TagW-1:0] out_tag
);

  // Clock edges since reset, saturating at the lane latency
  logic [CountW-1:0] cycles_q;
  logic settled;

  assign settled = cycles_q == CountW'(LaneLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (!settled) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    !settled || out_valid == $past(in_valid, LaneLatency));

  tag_follows_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    !settled || !out_valid || out_tag == $past(in_tag, LaneLatency));
  // verilog_format: on
  /* verilator lint_on TICKCOUNT */

endmodule

bind sj_aes_lane sj_aes_lane_chk #(
    .TagW(TagW)
) u_aes_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_tag  (out_tag)
);
