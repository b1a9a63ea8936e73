// Contract of the cipher lanes of one direction, lane inputs to lane outputs
`include "sj_contract.svh"

module sj_lane_contract
  import sj_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter int Lanes  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic      [Lanes-1:0] seq_lane_valid,
    input lane_tag_t [Lanes-1:0] seq_lane_tag,
    input logic      [Lanes-1:0] lane_seq_valid,
    input lane_tag_t [Lanes-1:0] lane_seq_tag
);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [LaneLatency-1:0] valid_q;
    lane_tag_t tag_q[LaneLatency];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[LaneLatency-2:0], seq_lane_valid[lane]};
      end
    end

    always_ff @(posedge clk) begin
      tag_q[0] <= seq_lane_tag[lane];
      for (int stage = 1; stage < LaneLatency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end

    `SJ_CONTRACT(leaves_on_time, lane_seq_valid[lane] == valid_q[LaneLatency-1])
    `SJ_CONTRACT(keeps_tag, !lane_seq_valid[lane] || (lane_seq_tag[lane] == tag_q[LaneLatency-1]))
  end

endmodule
