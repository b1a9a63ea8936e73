// Ingress of one direction: the AXI4-Stream port with its framing checks and
// header queue, the chunk buffer, and the repacker with the carry record.
module sj_ingress
  import sj_pkg::*;
#(
    parameter  int Lanes     = 1,
    parameter  int NumCtx    = 64,
    parameter  bit TweakSlot = 1'b0,
    localparam int BeatW     = Lanes * BlockW
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Stream slave
    input  logic                   s_tvalid,
    output logic                   s_tready,
    input  logic [      BeatW-1:0] s_tdata,
    input  logic                   s_tlast,
    input  logic [       CtxW-1:0] s_tuser_ctx,
    input  logic [ChunkBytesW-1:0] s_tuser_bytes,

    // Bubble request from the tweak generator, used when TweakSlot is set
    input logic twk_ing_bubble,

    // Chunk headers to the planner
    output logic       ing_ctx_hdr_valid,
    input  logic       ctx_ing_hdr_ready,
    output chunk_hdr_t ing_ctx_hdr,

    // Plan segments from the planner
    input  logic ctx_ing_seg_valid,
    output logic ing_ctx_seg_ready,
    input  seg_t ctx_ing_seg,

    // Piece groups to the sequencer
    output logic               ing_seq_valid,
    input  logic               seq_ing_ready,
    output group_t             ing_seq_group,
    output logic   [Lanes-1:0] ing_seq_lane_valid,
    output piece_t [Lanes-1:0] ing_seq_piece,

    // Framing errors
    output logic     ing_reg_err_valid,
    output err_rpt_t ing_reg_err
);

  logic cbuf_port_space;
  logic port_cbuf_reserve;
  logic port_cbuf_valid;
  logic [BeatW-1:0] port_cbuf_data;
  logic port_cbuf_failed;
  logic port_cbuf_last;

  logic [1:0] cbuf_rpk_count;
  logic [1:0][BeatW-1:0] cbuf_rpk_data;
  logic [1:0] cbuf_rpk_failed;
  // Chunk-end bits of the window, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] cbuf_rpk_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] rpk_cbuf_pop;

  sj_ing_port #(
      .Lanes    (Lanes),
      .TweakSlot(TweakSlot)
  ) u_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tvalid         (s_tvalid),
      .s_tready         (s_tready),
      .s_tdata          (s_tdata),
      .s_tlast          (s_tlast),
      .s_tuser_ctx      (s_tuser_ctx),
      .s_tuser_bytes    (s_tuser_bytes),
      .twk_ing_bubble   (twk_ing_bubble),
      .cbuf_port_space  (cbuf_port_space),
      .port_cbuf_reserve(port_cbuf_reserve),
      .port_cbuf_valid  (port_cbuf_valid),
      .port_cbuf_data   (port_cbuf_data),
      .port_cbuf_failed (port_cbuf_failed),
      .port_cbuf_last   (port_cbuf_last),
      .ing_ctx_hdr_valid(ing_ctx_hdr_valid),
      .ctx_ing_hdr_ready(ctx_ing_hdr_ready),
      .ing_ctx_hdr      (ing_ctx_hdr),
      .ing_reg_err_valid(ing_reg_err_valid),
      .ing_reg_err      (ing_reg_err)
  );

  sj_ing_cbuf #(
      .Lanes(Lanes)
  ) u_cbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cbuf_reserve(port_cbuf_reserve),
      .cbuf_port_space  (cbuf_port_space),
      .port_cbuf_valid  (port_cbuf_valid),
      .port_cbuf_data   (port_cbuf_data),
      .port_cbuf_failed (port_cbuf_failed),
      .port_cbuf_last   (port_cbuf_last),
      .cbuf_rpk_count   (cbuf_rpk_count),
      .cbuf_rpk_data    (cbuf_rpk_data),
      .cbuf_rpk_failed  (cbuf_rpk_failed),
      .cbuf_rpk_last    (cbuf_rpk_last),
      .rpk_cbuf_pop     (rpk_cbuf_pop)
  );

  sj_repack #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_repack (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_ing_seg_valid (ctx_ing_seg_valid),
      .ing_ctx_seg_ready (ing_ctx_seg_ready),
      .ctx_ing_seg       (ctx_ing_seg),
      .cbuf_rpk_count    (cbuf_rpk_count),
      .cbuf_rpk_data     (cbuf_rpk_data),
      .cbuf_rpk_failed   (cbuf_rpk_failed),
      .rpk_cbuf_pop      (rpk_cbuf_pop),
      .ing_seq_valid     (ing_seq_valid),
      .seq_ing_ready     (seq_ing_ready),
      .ing_seq_group     (ing_seq_group),
      .ing_seq_lane_valid(ing_seq_lane_valid),
      .ing_seq_piece     (ing_seq_piece)
  );

endmodule
