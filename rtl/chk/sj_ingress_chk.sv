// Checks for sj_ingress: held outputs and beats per chunk against its header
module sj_ingress_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    localparam int BeatBytes = Lanes * BlockW / 8,
    localparam int BeatShift = $clog2(BeatBytes)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ing_ctx_hdr_valid,
    input logic             ctx_ing_hdr_ready,
    input chunk_hdr_t       ing_ctx_hdr,
    input logic             ctx_ing_seg_valid,
    input logic             ing_ctx_seg_ready,
    input seg_t             ctx_ing_seg,
    input logic             ing_reg_err_valid,
    input err_rpt_t         ing_reg_err,
    input logic       [1:0] rpk_cbuf_pop,
    input logic       [1:0] cbuf_rpk_last
);

  // Headers whose chunk is still being read, far more than can be in flight
  localparam int Slots = 256;

  logic [15:0] beats_mem[Slots];
  logic [15:0] bytes_mem[Slots];
  logic [7:0] beats_head_q;
  logic [7:0] beats_tail_q;
  logic [7:0] bytes_head_q;
  logic [7:0] bytes_tail_q;
  logic [15:0] beats_popped_q;
  logic [15:0] seg_bytes_q;

  logic hdr_fire;
  logic seg_fire;
  logic [1:0] lasts_popped;
  logic [15:0] beats_now;
  logic [15:0] seg_bytes_now;
  logic beats_wrong;
  logic bytes_wrong;

  assign hdr_fire = ing_ctx_hdr_valid && ctx_ing_hdr_ready;
  assign seg_fire = ctx_ing_seg_valid && ing_ctx_seg_ready;
  assign lasts_popped[0] = rpk_cbuf_pop != 2'd0 && cbuf_rpk_last[0];
  assign lasts_popped[1] = rpk_cbuf_pop == 2'd2 && cbuf_rpk_last[1];
  assign beats_now = beats_popped_q + 16'(rpk_cbuf_pop);
  assign seg_bytes_now = seg_bytes_q + 16'(ctx_ing_seg.seg_bytes);

  // A chunk ends on its last beat only, so two pops never cross a chunk end
  assign beats_wrong = (lasts_popped[0] && rpk_cbuf_pop == 2'd2)
      || (lasts_popped != '0
          && (beats_head_q == beats_tail_q || beats_mem[beats_head_q] != beats_now));
  assign bytes_wrong = seg_fire && ctx_ing_seg.chunk_last
      && (bytes_head_q == bytes_tail_q || bytes_mem[bytes_head_q] != seg_bytes_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_head_q   <= '0;
      beats_tail_q   <= '0;
      bytes_head_q   <= '0;
      bytes_tail_q   <= '0;
      beats_popped_q <= '0;
      seg_bytes_q    <= '0;
    end else begin
      if (hdr_fire) begin
        beats_tail_q <= beats_tail_q + 1'b1;
        bytes_tail_q <= bytes_tail_q + 1'b1;
      end
      if (lasts_popped != '0) begin
        beats_popped_q <= '0;
        beats_head_q   <= beats_head_q + 1'b1;
      end else begin
        beats_popped_q <= beats_now;
      end
      if (seg_fire && ctx_ing_seg.chunk_last) begin
        seg_bytes_q  <= '0;
        bytes_head_q <= bytes_head_q + 1'b1;
      end else if (seg_fire) begin
        seg_bytes_q <= seg_bytes_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      beats_mem[beats_tail_q] <= (16'(ing_ctx_hdr.bytes) + 16'(BeatBytes - 1)) >> BeatShift;
      bytes_mem[bytes_tail_q] <= 16'(ing_ctx_hdr.bytes);
    end
  end

  beats_per_chunk_match_header :
  assert property (@(posedge clk) disable iff (!rst_n) !beats_wrong);

  segment_bytes_match_header :
  assert property (@(posedge clk) disable iff (!rst_n) !bytes_wrong);

  header_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_ctx_hdr_valid && !ctx_ing_hdr_ready |=> ing_ctx_hdr_valid && $stable(
      ing_ctx_hdr
  ));

  header_bad_means_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_ctx_hdr_valid && ing_ctx_hdr.bad |-> ing_ctx_hdr.bytes == ChunkBytesW'(BeatBytes));

  tail_segment_flushes :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.tail |-> ctx_ing_seg.flush && !ctx_ing_seg.idle);

  carry_only_segment_after_its_pieces :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.chunk_last && !ctx_ing_seg.last_piece |->
      !ctx_ing_seg.flush && !ctx_ing_seg.out_last);

  error_is_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_reg_err_valid |-> ing_reg_err.code == ErrFraming);

endmodule

bind sj_ingress sj_ingress_chk #(.Lanes(Lanes)) u_ingress_chk (.*);
