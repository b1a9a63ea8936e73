// Lane exits of the XTS sequencer: the tweak and key check delay line beside
// each lane, and the post-XOR into the output flops
module sj_seq_exit
  import sj_pkg::*;
#(
    parameter int Lanes = 1
) (
    input logic clk,
    input logic rst_n,

    // Entries into the delay lines, beside the lane requests
    input logic [Lanes-1:0]             line_in_valid,
    input logic [Lanes-1:0][BlockW-1:0] line_in_tweak,
    input logic [Lanes-1:0]             line_in_key_fail,

    // Lane results and the waiting tail's bytes
    input logic      [ Lanes-1:0]             lane_seq_valid,
    input logic      [ Lanes-1:0][BlockW-1:0] lane_seq_block,
    input lane_tag_t [ Lanes-1:0]             lane_seq_tag,
    input logic      [BlockW-1:0]             side_tail_q,

    output logic       [Lanes-1:0] eg_valid_q,
    output seq_piece_t [Lanes-1:0] eg_piece_q
);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [LaneLatency-1:0] line_valid_q;
    logic [BlockW-1:0] line_tweak_q[LaneLatency];
    logic [LaneLatency-1:0] line_key_fail_q;
    logic [BlockW-1:0] out_tweak;
    logic out_key_fail;

    // Delay line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q <= '0;
      end else begin
        line_valid_q <= {line_valid_q[LaneLatency-2:0], line_in_valid[lane]};
      end
    end

    always_ff @(posedge clk) begin
      if (line_in_valid[lane]) begin
        line_tweak_q[0] <= line_in_tweak[lane];
        line_key_fail_q[0] <= line_in_key_fail[lane];
      end
      for (int stage = 1; stage < LaneLatency; stage++) begin
        if (line_valid_q[stage-1]) begin
          line_tweak_q[stage] <= line_tweak_q[stage-1];
          line_key_fail_q[stage] <= line_key_fail_q[stage-1];
        end
      end
    end

    assign out_tweak = line_tweak_q[LaneLatency-1];
    assign out_key_fail = line_key_fail_q[LaneLatency-1];

    // Post-XOR. A tail marker picks its bytes up from the side register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eg_valid_q[lane] <= 1'b0;
      end else begin
        eg_valid_q[lane] <= lane_seq_valid[lane] && !lane_seq_tag[lane].tweak;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_seq_valid[lane] && !lane_seq_tag[lane].tweak) begin
        eg_piece_q[lane].data <= (lane_seq_tag[lane].fail || out_key_fail) ? '0
            : (lane_seq_tag[lane].tail ? side_tail_q : (lane_seq_block[lane] ^ out_tweak));
        eg_piece_q[lane].bytes <= lane_seq_tag[lane].bytes;
        eg_piece_q[lane].ctx <= lane_seq_tag[lane].ctx;
        eg_piece_q[lane].fail <= lane_seq_tag[lane].fail || out_key_fail;
        eg_piece_q[lane].chunk_last <= lane_seq_tag[lane].chunk_last;
        eg_piece_q[lane].hold <= lane_seq_tag[lane].hold;
        eg_piece_q[lane].tail <= lane_seq_tag[lane].tail;
        eg_piece_q[lane].recomb <= lane_seq_tag[lane].recomb;
      end
    end
  end

endmodule
