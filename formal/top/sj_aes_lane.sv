// Cut lane for the top-level proof, used for both directions: the real valid
// and tag pipeline with the block carried beside the tag and the cipher
// replaced by a fixed mask, another one for recombined blocks and zero for
// tweak encryptions
module sj_aes_lane
  import sj_pkg::*;
  import sj_fv_pkg::*;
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

  logic [LaneLatency-1:0] unused_stage_enable;
  logic [     BlockW-1:0] carried;
  lane_tag_t              out_fields;
  logic                   unused_key;

  sj_lane_ctl #(
      .TagW (TagW + BlockW),
      .Depth(LaneLatency)
  ) u_lane_ctl (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_tag      ({in_tag, in_block}),
      .out_valid   (out_valid),
      .out_tag     ({out_tag, carried}),
      .stage_enable(unused_stage_enable)
  );

  if (TagW != LaneTagW) begin : g_tag_check
    $error("the cut lane reads the recomb bit of a lane_tag_t tag");
  end

  assign out_fields = out_tag;
  // Every tweak comes out zero, so every alpha step and tweak XOR after it is
  // the identity and the solver never carries a 128-bit tweak
  assign out_block  = out_fields.tweak ? '0
                    : carried ^ (out_fields.recomb ? RecombMask : CipherMask);
  assign unused_key = ^{in_key, in_key256};

endmodule
