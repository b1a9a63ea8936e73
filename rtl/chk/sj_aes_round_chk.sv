// Key clearing checks for the key step of both lanes
module sj_aes_round_chk
  import sj_pkg::*;
  import sj_aes_pkg::*;
(
    input logic                    clk,
    input logic                    sub_enable,
    input logic                    mix_enable,
    input key_window_t             sub_key,
    input logic        [WordW-1:0] sub_word,
    input key_window_t             mix_key
);

  // The round has no reset. A stage that took no block in one cycle must
  // hold a zero key window in the next, from the first clock edge on.
  // verilog_format: off
  idle_sub_stage_key_zero :
  assert property (@(posedge clk) !sub_enable |=> sub_key == '0 && sub_word == '0);

  idle_mix_stage_key_zero :
  assert property (@(posedge clk) !mix_enable |=> mix_key == '0);
  // verilog_format: on

endmodule

bind sj_aes_key_step sj_aes_round_chk u_aes_round_chk (
    .clk       (clk),
    .sub_enable(sub_enable),
    .mix_enable(mix_enable),
    .sub_key   (sub_q.key),
    .sub_word  (sub_q.sub_word),
    .mix_key   (mix_q.key)
);
