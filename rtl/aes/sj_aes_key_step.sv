// One round's slice of the key schedule, shared by both lanes. The first
// stage passes one word of the key window through SubWord, and the second
// derives the round key, forward in the encrypt lane and backward in the
// decrypt lane, and moves the window on. Both stages load a zero window in
// every cycle that brings no block.
module sj_aes_key_step
  import sj_pkg::*;
  import sj_aes_pkg::*;
#(
    parameter int Round   = 1,
    parameter bit Decrypt = 1'b0
) (
    input  logic                     clk,
    input  logic                     sub_enable,
    input  logic                     mix_enable,
    input  key_window_t              in_key,
    input  logic                     in_key256,
    output logic                     sub_key256,
    output logic        [BlockW-1:0] round_key,
    output key_window_t              out_key,
    output logic                     out_key256
);

  localparam int WordBytes = WordW / 8;

  // The decrypt lane uses round key 10 - r for AES-128 and 14 - r for
  // AES-256, and its step derives key j - 1 (AES-128) or j - 2 (AES-256)
  // from key j.
  localparam bit Only256 = Round > Rounds128;
  localparam logic [7:0] Rcon128 =
      Decrypt ? round_constant(Rounds128 + 1 - Round) : round_constant(Round);
  localparam logic [7:0] Rcon256 =
      Decrypt ? round_constant((Rounds + 1 - Round) / 2) : round_constant((Round + 1) / 2);
  localparam bit Rotate256 = (Round % 2) == 1;

  typedef struct packed {
    logic             key256;
    logic [WordW-1:0] sub_word;
    key_window_t      key;
  } sub_stage_t;

  typedef struct packed {
    logic        key256;
    key_window_t key;
  } mix_stage_t;

  sub_stage_t sub_d;
  sub_stage_t sub_q;
  mix_stage_t mix_d;
  mix_stage_t mix_q;

  logic [WordW-1:0] key_word;
  logic [WordW-1:0] sub_word;

  // Going backward, the AES-128 word before the oldest key is recovered from
  // the two top words of the current key.
  if (Only256) begin : g_word_256
    assign key_word = in_key.high[BlockW-1-:WordW];
  end else if (Decrypt) begin : g_word_back
    assign key_word = in_key256 ? in_key.high[BlockW-1-:WordW]
        : in_key.low[BlockW-1-:WordW] ^ in_key.low[BlockW-WordW-1-:WordW];
  end else begin : g_word_any
    assign key_word = in_key256 ? in_key.high[BlockW-1-:WordW] : in_key.low[BlockW-1-:WordW];
  end

  for (genvar i = 0; i < WordBytes; i++) begin : g_sub_word
    sj_aes_sbox u_sbox (
        .in_byte (key_word[8*i+:8]),
        .out_byte(sub_word[8*i+:8])
    );
  end

  always_comb begin
    sub_d.key256 = in_key256;
    sub_d.sub_word = sub_word;
    sub_d.key = in_key;
  end

  // Sub stage, key cleared when idle
  always_ff @(posedge clk) begin
    if (sub_enable) begin
      sub_q <= sub_d;
    end else begin
      sub_q.sub_word <= '0;
      sub_q.key <= '0;
    end
  end

  // Round key
  logic [ WordW-1:0] temp128;
  logic [ WordW-1:0] temp256;
  logic [ WordW-1:0] temp;
  logic [BlockW-1:0] expanded;

  assign temp128 = rot_word(sub_q.sub_word) ^ WordW'(Rcon128);
  assign temp256 = Rotate256 ? rot_word(sub_q.sub_word) ^ WordW'(Rcon256) : sub_q.sub_word;
  assign temp = (sub_q.key256 || Only256) ? temp256 : temp128;

  if (Decrypt) begin : g_backward
    assign expanded = expand_backward(sub_q.key.low, temp);
  end else begin : g_forward
    assign expanded = expand_forward(sub_q.key.low, temp);
  end

  assign round_key = sub_q.key256 ? sub_q.key.high : expanded;

  // Next window
  always_comb begin
    mix_d.key256 = sub_q.key256;
    if (sub_q.key256 || Only256) begin
      mix_d.key = '{high: expanded, low: sub_q.key.high};
    end else begin
      mix_d.key = '{high: sub_q.key.high, low: expanded};
    end
  end

  always_ff @(posedge clk) begin
    if (mix_enable) begin
      mix_q <= mix_d;
    end else begin
      mix_q.key <= '0;
    end
  end

  assign sub_key256 = sub_q.key256;
  assign out_key = mix_q.key;
  assign out_key256 = mix_q.key256;

endmodule
