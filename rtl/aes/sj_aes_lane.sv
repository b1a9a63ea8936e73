// AES lane, one block per cycle with AES-128 or AES-256 chosen per block. Each
// of the 14 rounds takes two stages and steps the key schedule beside the data
// from the block's own key, so every block leaves exactly LaneLatency cycles
// after it enters and the lane never stalls. AES-128 blocks finish in round 10
// and ride through the other four. With Decrypt set the rounds are inverse
// rounds, and in_key carries the final round key in its low half (for AES-256,
// round key 13 above it) so that the schedule can run backward.
module sj_aes_lane
  import sj_pkg::*;
  import sj_aes_pkg::*;
#(
    parameter int TagW    = 8,
    parameter bit Decrypt = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [BlockW-1:0] in_block,
    input  logic [  KeyW-1:0] in_key,
    input  logic              in_key256,
    input  logic [  TagW-1:0] in_tag,
    output logic              out_valid,
    output logic [BlockW-1:0] out_block,
    output logic [  TagW-1:0] out_tag
);

  if (LaneLatency != 2 * Rounds) begin : g_latency_check
    $error("LaneLatency must be two stages for each of the %0d rounds", Rounds);
  end

  logic [LaneLatency-1:0] stage_enable;

  sj_lane_ctl #(
      .TagW (TagW),
      .Depth(LaneLatency)
  ) u_lane_ctl (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_tag      (in_tag),
      .out_valid   (out_valid),
      .out_tag     (out_tag),
      .stage_enable(stage_enable)
  );

  logic [Rounds:0][BlockW-1:0] round_state;
  key_window_t [Rounds:0] round_key;
  logic [Rounds:0] round_key256;
  logic unused_last_key;

  assign round_state[0] = in_block;
  assign round_key[0] = in_key;
  assign round_key256[0] = in_key256;

  for (genvar r = 1; r <= Rounds; r++) begin : g_round
    if (Decrypt) begin : g_cipher
      sj_aes_dec_round #(
          .Round(r)
      ) u_round (
          .clk       (clk),
          .sub_enable(stage_enable[2*r-2]),
          .mix_enable(stage_enable[2*r-1]),
          .in_state  (round_state[r-1]),
          .in_key    (round_key[r-1]),
          .in_key256 (round_key256[r-1]),
          .out_state (round_state[r]),
          .out_key   (round_key[r]),
          .out_key256(round_key256[r])
      );
    end else begin : g_cipher
      sj_aes_enc_round #(
          .Round(r)
      ) u_round (
          .clk       (clk),
          .sub_enable(stage_enable[2*r-2]),
          .mix_enable(stage_enable[2*r-1]),
          .in_state  (round_state[r-1]),
          .in_key    (round_key[r-1]),
          .in_key256 (round_key256[r-1]),
          .out_state (round_state[r]),
          .out_key   (round_key[r]),
          .out_key256(round_key256[r])
      );
    end
  end

  assign out_block = round_state[Rounds];

  // The last round's key window has no reader
  assign unused_last_key = ^{round_key[Rounds], round_key256[Rounds]};

endmodule
