// Key cover points of one data lane. The tweak generator's own lane carries a
// one-bit tag and has no covers here.
module sj_cover_lane_chk
  import sj_pkg::*;
#(
    parameter int TagW    = LaneTagW,
    parameter bit Decrypt = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic [KeyW-1:0] in_key,
    input logic            in_key256,
    input logic [TagW-1:0] in_tag
);

  localparam int FoldW = 16;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  if (TagW == LaneTagW) begin : g_data
    lane_tag_t tag;
    logic data_block;
    logic [FoldW-1:0] key_fold;
    logic last_data_q;
    logic [FoldW-1:0] last_fold_q;
    logic key_change;

    assign tag = lane_tag_t'(in_tag);
    assign data_block = in_valid && !tag.fail && !tag.tail && !tag.tweak;

    // We keep a 16-bit fold of the last key rather than the key, so that no
    // checker flop holds a key word after a zeroize. A fold that differs
    // still proves that the key changed.
    always_comb begin
      key_fold = '0;
      for (int word = 0; word < KeyW / FoldW; word++) begin
        key_fold = key_fold ^ in_key[FoldW*word+:FoldW];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_data_q <= 1'b0;
        last_fold_q <= '0;
      end else begin
        last_data_q <= data_block;
        if (data_block) begin
          last_fold_q <= key_fold;
        end
      end
    end

    assign key_change = data_block && last_data_q && (key_fold != last_fold_q);

    // verilog_format: off
    if (Decrypt) begin : g_dec
      dec_lane_aes128     : cover property (data_block && !in_key256);
      dec_lane_aes256     : cover property (data_block && in_key256);
      dec_lane_key_change : cover property (key_change);
    end else begin : g_enc
      enc_lane_aes128     : cover property (data_block && !in_key256);
      enc_lane_aes256     : cover property (data_block && in_key256);
      enc_lane_key_change : cover property (key_change);
    end
    // verilog_format: on
  end else begin : g_other
    logic unused_lane;
    assign unused_lane = ^{in_valid, in_key, in_key256, in_tag};
  end

endmodule

bind sj_aes_lane sj_cover_lane_chk #(
    .TagW   (TagW),
    .Decrypt(Decrypt)
) u_cover_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_key   (in_key),
    .in_key256(in_key256),
    .in_tag   (in_tag)
);
