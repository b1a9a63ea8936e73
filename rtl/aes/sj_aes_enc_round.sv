// One round of the forward cipher in two stages. The first stage substitutes
// the state bytes and the second finishes the round with the round key from
// the key step beside it. AES-128 blocks take their final round in round 10
// and pass unchanged through rounds 11 to 14.
module sj_aes_enc_round
  import sj_pkg::*;
  import sj_aes_pkg::*;
#(
    parameter int Round = 1
) (
    input  logic                     clk,
    input  logic                     sub_enable,
    input  logic                     mix_enable,
    input  logic        [BlockW-1:0] in_state,
    input  key_window_t              in_key,
    input  logic                     in_key256,
    output logic        [BlockW-1:0] out_state,
    output key_window_t              out_key,
    output logic                     out_key256
);

  localparam int ByteCount = BlockW / 8;

  // Only AES-256 blocks are transformed past round 10
  localparam bit Only256 = Round > Rounds128;
  localparam bit Last128 = Round == Rounds128;
  localparam bit Last256 = Round == Rounds;

  logic [BlockW-1:0] sub_input;
  logic [BlockW-1:0] sub_bytes;
  logic [BlockW-1:0] sub_state_d;
  logic [BlockW-1:0] sub_state_q;
  logic [BlockW-1:0] mix_state_d;
  logic [BlockW-1:0] mix_state_q;
  logic sub_key256;
  logic [BlockW-1:0] round_key;

  // SubBytes, with the initial AddRoundKey folded into round 1
  if (Round == 1) begin : g_first_key
    assign sub_input = in_state ^ in_key.low;
  end else begin : g_chained
    assign sub_input = in_state;
  end

  for (genvar i = 0; i < ByteCount; i++) begin : g_sub_bytes
    sj_aes_sbox u_sbox (
        .in_byte (sub_input[8*i+:8]),
        .out_byte(sub_bytes[8*i+:8])
    );
  end

  assign sub_state_d = (Only256 && !in_key256) ? sub_input : sub_bytes;

  always_ff @(posedge clk) begin
    if (sub_enable) begin
      sub_state_q <= sub_state_d;
    end
  end

  sj_aes_key_step #(
      .Round  (Round),
      .Decrypt(1'b0)
  ) u_key_step (
      .clk       (clk),
      .sub_enable(sub_enable),
      .mix_enable(mix_enable),
      .in_key    (in_key),
      .in_key256 (in_key256),
      .sub_key256(sub_key256),
      .round_key (round_key),
      .out_key   (out_key),
      .out_key256(out_key256)
  );

  // ShiftRows, MixColumns and AddRoundKey
  logic [BlockW-1:0] shifted;
  logic [BlockW-1:0] mixed;
  logic final_round;
  logic pass_mix;

  assign shifted = shift_rows(sub_state_q);
  assign mixed = mix_columns(shifted);
  assign final_round = sub_key256 ? Last256 : Last128;
  assign pass_mix = Only256 && !sub_key256;

  always_comb begin
    if (pass_mix) begin
      mix_state_d = sub_state_q;
    end else begin
      mix_state_d = (final_round ? shifted : mixed) ^ round_key;
    end
  end

  always_ff @(posedge clk) begin
    if (mix_enable) begin
      mix_state_q <= mix_state_d;
    end
  end

  assign out_state = mix_state_q;

endmodule
