// Delay checks for sj_lane_ctl, whose ports are also the AES lane's valid and tag
module sj_lane_ctl_chk #(
    parameter  int TagW   = 8,
    parameter  int Depth  = 28,
    localparam int CountW = $clog2(Depth + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [ TagW-1:0] in_tag,
    input logic             out_valid,
    input logic [ TagW-1:0] out_tag,
    input logic [Depth-1:0] stage_enable
);

  // Clock edges since reset, saturating at Depth
  logic [CountW-1:0] cycles_q;
  logic settled;

  assign settled = cycles_q == CountW'(Depth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (!settled) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // Each property is one expression so that a formal harness can take it over
  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  valid_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !settled || out_valid == $past(in_valid, Depth));

  tag_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !settled || !out_valid || out_tag == $past(in_tag, Depth));
  // verilog_format: on
  /* verilator lint_on TICKCOUNT */

  empty_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) settled || !out_valid);

  first_enable_is_input :
  assert property (@(posedge clk) disable iff (!rst_n) stage_enable[0] == in_valid);

endmodule

bind sj_lane_ctl sj_lane_ctl_chk #(
    .TagW (TagW),
    .Depth(Depth)
) u_lane_ctl_chk (.*);
