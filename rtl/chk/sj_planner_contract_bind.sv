// Segment and egress header contracts of both planners, asserted in sj_top
module sj_planner_contract_bind
  import sj_pkg::*;
#(
    parameter int NumCtx = 64
) (
    input logic clk,
    input logic rst_n,

    input logic       [1:0] ing_ctx_hdr_valid,
    input logic       [1:0] ctx_ing_hdr_ready,
    input chunk_hdr_t [1:0] ing_ctx_hdr,

    input logic      [     1:0] intake_plan_wr_valid,
    input logic      [     1:0] plan_intake_wr_ready,
    input logic      [CtxW-1:0] intake_plan_wr_ctx,
    input plan_rec_t            intake_plan_wr_rec,

    input logic [1:0] ctx_ing_seg_valid,
    input logic [1:0] ing_ctx_seg_ready,
    input seg_t [1:0] ctx_ing_seg,

    input logic    [1:0] ctx_eg_hdr_valid,
    input logic    [1:0] eg_ctx_hdr_ready,
    input eg_hdr_t [1:0] ctx_eg_hdr
);

  localparam int ChunkDepth = 8;
  localparam int ChunkCntW = $clog2(ChunkDepth) + 1;
  localparam int EgBytesW = ChunkBytesW + 1;

  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    logic chunk_begin;
    logic chunk_done;
    logic [CtxW-1:0] chunk_ctx;
    logic [EgBytesW-1:0] chunk_eg_bytes;
    logic chunk_io_end;
    logic chunk_hdr_late;
    logic [ChunkCntW-1:0] chunks_open;

    sj_seg_contract #(
        .Assume    (1'b0),
        .NumCtx    (NumCtx),
        .ChunkDepth(ChunkDepth)
    ) u_seg_contract (
        .clk           (clk),
        .rst_n         (rst_n),
        .hdr_valid     (ing_ctx_hdr_valid[dir]),
        .hdr_ready     (ctx_ing_hdr_ready[dir]),
        .hdr           (ing_ctx_hdr[dir]),
        .start_valid   (intake_plan_wr_valid[dir]),
        .start_ready   (plan_intake_wr_ready[dir]),
        .start_ctx     (intake_plan_wr_ctx),
        .start_rec     (intake_plan_wr_rec),
        .seg_valid     (ctx_ing_seg_valid[dir]),
        .seg_ready     (ing_ctx_seg_ready[dir]),
        .seg           (ctx_ing_seg[dir]),
        .chunk_begin   (chunk_begin),
        .chunk_done    (chunk_done),
        .chunk_ctx     (chunk_ctx),
        .chunk_eg_bytes(chunk_eg_bytes),
        .chunk_io_end  (chunk_io_end),
        .chunk_hdr_late(chunk_hdr_late),
        .chunks_open   (chunks_open),
        .io_open       ()
    );

    sj_eg_hdr_contract #(
        .Assume    (1'b0),
        .ChunkDepth(ChunkDepth)
    ) u_eg_hdr_contract (
        .clk           (clk),
        .rst_n         (rst_n),
        .hdr_valid     (ctx_eg_hdr_valid[dir]),
        .hdr_ready     (eg_ctx_hdr_ready[dir]),
        .hdr           (ctx_eg_hdr[dir]),
        .chunk_begin   (chunk_begin),
        .chunk_done    (chunk_done),
        .chunk_ctx     (chunk_ctx),
        .chunk_eg_bytes(chunk_eg_bytes),
        .chunk_io_end  (chunk_io_end),
        .chunk_hdr_late(chunk_hdr_late),
        .chunks_open   (chunks_open)
    );
  end

endmodule

bind sj_top sj_planner_contract_bind #(
    .NumCtx(NumCtx)
) u_planner_contract_bind (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_ctx_hdr_valid   (ing_ctx_hdr_valid),
    .ctx_ing_hdr_ready   (ctx_ing_hdr_ready),
    .ing_ctx_hdr         (ing_ctx_hdr),
    .intake_plan_wr_valid(u_ctx.intake_plan_wr_valid),
    .plan_intake_wr_ready(u_ctx.plan_intake_wr_ready),
    .intake_plan_wr_ctx  (u_ctx.intake_plan_wr_ctx),
    .intake_plan_wr_rec  (u_ctx.intake_plan_wr_rec),
    .ctx_ing_seg_valid   (ctx_ing_seg_valid),
    .ing_ctx_seg_ready   (ing_ctx_seg_ready),
    .ctx_ing_seg         (ctx_ing_seg),
    .ctx_eg_hdr_valid    (ctx_eg_hdr_valid),
    .eg_ctx_hdr_ready    (eg_ctx_hdr_ready),
    .ctx_eg_hdr          (ctx_eg_hdr)
);
