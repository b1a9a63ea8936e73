// Unit testbench top: one AES lane beside a free-standing S-box for the exhaustive table check
module sj_aes_lane_tb
  import sj_pkg::*;
#(
    parameter int TagW    = 16,
    parameter bit Inverse = 1'b0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic [     BlockW-1:0] in_block,
    input  logic [       KeyW-1:0] in_key,
    input  logic                   in_key256,
    input  logic [       TagW-1:0] in_tag,
    output logic                   out_valid,
    output logic [     BlockW-1:0] out_block,
    output logic [       TagW-1:0] out_tag,
    output logic [LaneLatency-1:0] stage_key_zero,
    input  logic [            7:0] sbox_in,
    output logic [            7:0] sbox_out
);

  sj_aes_lane #(
      .TagW   (TagW),
      .Decrypt(Inverse)
  ) u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_block (in_block),
      .in_key   (in_key),
      .in_key256(in_key256),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_block(out_block),
      .out_tag  (out_tag)
  );

  // S-box of the chosen direction
  if (Inverse) begin : g_sbox
    sj_aes_inv_sbox u_sbox (
        .in_byte (sbox_in),
        .out_byte(sbox_out)
    );
  end else begin : g_sbox
    sj_aes_sbox u_sbox (
        .in_byte (sbox_in),
        .out_byte(sbox_out)
    );
  end

  // Key window of each pipeline register, zero or not
  for (genvar r = 1; r <= LaneLatency / 2; r++) begin : g_stage_key
    assign stage_key_zero[2*r-2] =
        {u_lane.g_round[r].g_cipher.u_round.u_key_step.sub_q.key,
         u_lane.g_round[r].g_cipher.u_round.u_key_step.sub_q.sub_word} == '0;
    assign stage_key_zero[2*r-1] = u_lane.g_round[r].g_cipher.u_round.u_key_step.mix_q.key == '0;
  end

endmodule
