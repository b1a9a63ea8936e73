// Lane inputs of one direction, beside the sequencer in sj_top
module sj_lane_feed
  import sj_pkg::*;
#(
    parameter int Lanes     = 1,
    parameter bit TweakSlot = 1'b0
) (
    // Blocks from the sequencer, keyed by the key manager's answer
    input logic      [Lanes-1:0]             seq_lane_valid,
    input logic      [Lanes-1:0][BlockW-1:0] seq_lane_block,
    input logic      [Lanes-1:0]             seq_lane_key256,
    input lane_tag_t [Lanes-1:0]             seq_lane_tag,
    input logic      [ KeyW-1:0]             km_lane_key,

    // Tweak encryption from the generator, when TweakSlot is set
    input logic              twk_lane_valid,
    input logic [BlockW-1:0] twk_lane_block,
    input logic [  KeyW-1:0] twk_lane_key,
    input logic              twk_lane_key256,

    output logic      [Lanes-1:0]             lane_in_valid,
    output logic      [Lanes-1:0][BlockW-1:0] lane_in_block,
    output logic      [Lanes-1:0][  KeyW-1:0] lane_in_key,
    output logic      [Lanes-1:0]             lane_in_key256,
    output lane_tag_t [Lanes-1:0]             lane_in_tag
);

  // The key goes from the key manager to the lanes without passing the
  // sequencer, and a tweak encryption takes lane 0 ahead of the sequencer, so
  // that neither crosses a unit through logic alone
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      lane_in_valid[lane] = seq_lane_valid[lane];
      lane_in_block[lane] = seq_lane_block[lane];
      lane_in_key[lane] = km_lane_key;
      lane_in_key256[lane] = seq_lane_key256[lane];
      lane_in_tag[lane] = seq_lane_tag[lane];
      if (TweakSlot && (lane == 0) && twk_lane_valid) begin
        lane_in_valid[lane] = 1'b1;
        lane_in_block[lane] = twk_lane_block;
        lane_in_key[lane] = twk_lane_key;
        lane_in_key256[lane] = twk_lane_key256;
        lane_in_tag[lane] = '0;
        lane_in_tag[lane].tweak = 1'b1;
      end
    end
  end

endmodule
