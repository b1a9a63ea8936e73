// One round of the forward cipher in two stages, with its slice of the key
// schedule. The first stage substitutes the state bytes and one word of the
// key window, and the second finishes the round and moves the window on.
// AES-128 blocks take their final round in round 10 and pass unchanged
// through rounds 11 to 14.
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
  localparam int WordBytes = WordW / 8;

  // Only AES-256 blocks are transformed past round 10
  localparam bit Only256 = Round > Rounds128;
  localparam bit Last128 = Round == Rounds128;
  localparam bit Last256 = Round == Rounds;
  localparam logic [7:0] Rcon128 = round_constant(Round);
  localparam logic [7:0] Rcon256 = round_constant((Round + 1) / 2);
  localparam bit Rotate256 = (Round % 2) == 1;

  typedef struct packed {
    logic              key256;
    logic [WordW-1:0]  sub_word;
    key_window_t       key;
    logic [BlockW-1:0] state;
  } sub_stage_t;

  typedef struct packed {
    logic              key256;
    key_window_t       key;
    logic [BlockW-1:0] state;
  } mix_stage_t;

  sub_stage_t sub_d;
  sub_stage_t sub_q;
  mix_stage_t mix_d;
  mix_stage_t mix_q;

  logic [BlockW-1:0] sub_input;
  logic [BlockW-1:0] sub_bytes;
  logic [WordW-1:0] key_word;
  logic [WordW-1:0] sub_word;
  logic pass_sub;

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

  // SubWord on the window's newest word
  if (Only256) begin : g_word_256
    assign key_word = in_key.high[BlockW-1-:WordW];
  end else begin : g_word_any
    assign key_word = in_key256 ? in_key.high[BlockW-1-:WordW] : in_key.low[BlockW-1-:WordW];
  end

  for (genvar i = 0; i < WordBytes; i++) begin : g_sub_word
    sj_aes_sbox u_sbox (
        .in_byte (key_word[8*i+:8]),
        .out_byte(sub_word[8*i+:8])
    );
  end

  assign pass_sub = Only256 && !in_key256;

  always_comb begin
    sub_d.key256 = in_key256;
    sub_d.sub_word = sub_word;
    sub_d.key = in_key;
    sub_d.state = pass_sub ? sub_input : sub_bytes;
  end

  // The key window and SubWord load zeros in every cycle that brings no
  // block, so a stage that holds no block keeps no key behind.
  always_ff @(posedge clk) begin
    if (sub_enable) begin
      sub_q <= sub_d;
    end else begin
      sub_q.sub_word <= '0;
      sub_q.key <= '0;
    end
  end

  // Key schedule step
  logic [ WordW-1:0] temp128;
  logic [ WordW-1:0] temp256;
  logic [ WordW-1:0] temp;
  logic [BlockW-1:0] expanded;
  logic [BlockW-1:0] round_key;

  assign temp128 = rot_word(sub_q.sub_word) ^ WordW'(Rcon128);
  assign temp256 = Rotate256 ? rot_word(sub_q.sub_word) ^ WordW'(Rcon256) : sub_q.sub_word;
  assign temp = (sub_q.key256 || Only256) ? temp256 : temp128;
  assign expanded = expand_forward(sub_q.key.low, temp);
  assign round_key = sub_q.key256 ? sub_q.key.high : expanded;

  // ShiftRows, MixColumns and AddRoundKey
  logic [BlockW-1:0] shifted;
  logic [BlockW-1:0] mixed;
  logic final_round;
  logic pass_mix;

  assign shifted = shift_rows(sub_q.state);
  assign mixed = mix_columns(shifted);
  assign final_round = sub_q.key256 ? Last256 : Last128;
  assign pass_mix = Only256 && !sub_q.key256;

  always_comb begin
    mix_d.key256 = sub_q.key256;
    if (sub_q.key256 || Only256) begin
      mix_d.key = '{high: expanded, low: sub_q.key.high};
    end else begin
      mix_d.key = '{high: sub_q.key.high, low: expanded};
    end
    if (pass_mix) begin
      mix_d.state = sub_q.state;
    end else begin
      mix_d.state = (final_round ? shifted : mixed) ^ round_key;
    end
  end

  always_ff @(posedge clk) begin
    if (mix_enable) begin
      mix_q <= mix_d;
    end else begin
      mix_q.key <= '0;
    end
  end

  assign out_state = mix_q.state;
  assign out_key = mix_q.key;
  assign out_key256 = mix_q.key256;

endmodule
