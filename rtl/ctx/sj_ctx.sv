// Context table: descriptor intake, context bits and one planner per direction
module sj_ctx
  import sj_pkg::*;
#(
    parameter int NumCtx = 64,
    parameter int NumNs  = 8
) (
    input logic clk,
    input logic rst_n,

    // Descriptors
    input  logic  desc_valid,
    output logic  desc_ready,
    input  desc_t desc,

    // Namespace lookup for intake
    output logic      [NsW-1:0] ctx_scope_ns,
    input  ns_entry_t           scope_ctx_entry,

    // Chunk headers, one port per direction
    input  logic       [1:0] ing_ctx_hdr_valid,
    output logic       [1:0] ctx_ing_hdr_ready,
    input  chunk_hdr_t [1:0] ing_ctx_hdr,

    // Plan segments, each let through in sj_top once its egress header is taken
    output logic [1:0] ctx_ing_seg_offer,
    output logic [1:0] ctx_ing_seg_hdr_wait,
    input  logic [1:0] ing_ctx_seg_ready,
    output seg_t [1:0] ctx_ing_seg,

    // Egress chunk headers
    output logic    [1:0] ctx_eg_hdr_valid,
    input  logic    [1:0] eg_ctx_hdr_ready,
    output eg_hdr_t [1:0] ctx_eg_hdr,

    // Tweak requests: encrypt planner, decrypt planner, intake
    output logic       [2:0] ctx_twk_req_valid,
    input  logic       [2:0] twk_ctx_req_ready,
    output tweak_req_t [2:0] ctx_twk_req,

    // First tweak written to its record
    input logic            twk_ctx_setup_done,
    input logic [CtxW-1:0] twk_ctx_setup_ctx,

    // I/O end beats accepted at egress
    input logic [1:0]           eg_ctx_free_valid,
    input logic [1:0][CtxW-1:0] eg_ctx_free_ctx,

    // Status and control from the register file
    input  logic     [CtxW-1:0] reg_ctx_sel,
    output logic                ctx_reg_busy,
    output logic                ctx_reg_dir,
    output logic                ctx_reg_pending,
    output logic                ctx_reg_refuse_valid,
    output refuse_e             ctx_reg_refuse_cause,
    output logic     [CtxW-1:0] ctx_reg_refuse_ctx,
    output logic     [     2:0] ctx_reg_err_valid,
    output err_rpt_t [     2:0] ctx_reg_err
);

  localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic [NumCtx-1:0] intake_plan_busy;
  logic [NumCtx-1:0] intake_plan_dir;
  logic [NumCtx-1:0] intake_plan_pending;
  logic [1:0] intake_plan_wr_valid;
  logic [1:0] plan_intake_wr_ready;
  logic [CtxW-1:0] intake_plan_wr_ctx;
  plan_rec_t intake_plan_wr_rec;

  sj_ctx_intake #(
      .NumCtx(NumCtx),
      .NumNs (NumNs)
  ) u_intake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_valid          (desc_valid),
      .desc_ready          (desc_ready),
      .desc                (desc),
      .ctx_scope_ns        (ctx_scope_ns),
      .scope_ctx_entry     (scope_ctx_entry),
      .ctx_twk_req_valid   (ctx_twk_req_valid[2]),
      .twk_ctx_req_ready   (twk_ctx_req_ready[2]),
      .ctx_twk_req         (ctx_twk_req[2]),
      .twk_ctx_setup_done  (twk_ctx_setup_done),
      .twk_ctx_setup_ctx   (twk_ctx_setup_ctx),
      .eg_ctx_free_valid   (eg_ctx_free_valid),
      .eg_ctx_free_ctx     (eg_ctx_free_ctx),
      .intake_plan_busy    (intake_plan_busy),
      .intake_plan_dir     (intake_plan_dir),
      .intake_plan_pending (intake_plan_pending),
      .intake_plan_wr_valid(intake_plan_wr_valid),
      .plan_intake_wr_ready(plan_intake_wr_ready),
      .intake_plan_wr_ctx  (intake_plan_wr_ctx),
      .intake_plan_wr_rec  (intake_plan_wr_rec),
      .ctx_reg_refuse_valid(ctx_reg_refuse_valid),
      .ctx_reg_refuse_cause(ctx_reg_refuse_cause),
      .ctx_reg_refuse_ctx  (ctx_reg_refuse_ctx),
      .ctx_reg_err_valid   (ctx_reg_err_valid[2]),
      .ctx_reg_err         (ctx_reg_err[2])
  );

  // One planner per direction
  for (genvar dir = 0; dir < 2; dir++) begin : g_planner
    sj_planner #(
        .NumCtx(NumCtx),
        .Dir   (dir_e'(dir))
    ) u_planner (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ing_ctx_hdr_valid   (ing_ctx_hdr_valid[dir]),
        .ctx_ing_hdr_ready   (ctx_ing_hdr_ready[dir]),
        .ing_ctx_hdr         (ing_ctx_hdr[dir]),
        .ctx_ing_seg_offer   (ctx_ing_seg_offer[dir]),
        .ctx_ing_seg_hdr_wait(ctx_ing_seg_hdr_wait[dir]),
        .ing_ctx_seg_ready   (ing_ctx_seg_ready[dir]),
        .ctx_ing_seg         (ctx_ing_seg[dir]),
        .ctx_eg_hdr_valid    (ctx_eg_hdr_valid[dir]),
        .eg_ctx_hdr_ready    (eg_ctx_hdr_ready[dir]),
        .ctx_eg_hdr          (ctx_eg_hdr[dir]),
        .ctx_twk_req_valid   (ctx_twk_req_valid[dir]),
        .twk_ctx_req_ready   (twk_ctx_req_ready[dir]),
        .ctx_twk_req         (ctx_twk_req[dir]),
        .intake_plan_busy    (intake_plan_busy),
        .intake_plan_dir     (intake_plan_dir),
        .intake_plan_pending (intake_plan_pending),
        .intake_plan_wr_valid(intake_plan_wr_valid[dir]),
        .plan_intake_wr_ready(plan_intake_wr_ready[dir]),
        .intake_plan_wr_ctx  (intake_plan_wr_ctx),
        .intake_plan_wr_rec  (intake_plan_wr_rec),
        .ctx_reg_err_valid   (ctx_reg_err_valid[dir]),
        .ctx_reg_err         (ctx_reg_err[dir])
    );
  end

  // Status of the selected context
  logic sel_in_range;
  logic [IndexW-1:0] sel_index;

  assign sel_in_range    = 32'(reg_ctx_sel) < NumCtx;
  assign sel_index       = reg_ctx_sel[IndexW-1:0];

  // The status leaves from flops, so no register-file input reaches an output
  // in the same cycle. It trails the selection by one cycle, which an APB read
  // never sees.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_reg_busy    <= 1'b0;
      ctx_reg_dir     <= 1'b0;
      ctx_reg_pending <= 1'b0;
    end else begin
      ctx_reg_busy    <= sel_in_range && intake_plan_busy[sel_index];
      ctx_reg_dir     <= sel_in_range && intake_plan_dir[sel_index];
      ctx_reg_pending <= sel_in_range && intake_plan_pending[sel_index];
    end
  end

endmodule
