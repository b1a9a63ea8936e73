// sj_ctx with flat ports for the C++ harness
module tb_ctx
  import sj_pkg::*;
#(
    parameter int NumCtx = 64,
    parameter int NumNs  = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic [                    15:0] cfg_num_ctx,
    output logic [                    15:0] cfg_num_ns,
    input  logic                            desc_valid,
    output logic                            desc_ready,
    input  logic [       $bits(desc_t)-1:0] desc,
    output logic [                 NsW-1:0] ctx_scope_ns,
    input  logic [   $bits(ns_entry_t)-1:0] scope_ctx_entry,
    input  logic [                     1:0] ing_ctx_hdr_valid,
    output logic [                     1:0] ctx_ing_hdr_ready,
    input  logic [2*$bits(chunk_hdr_t)-1:0] ing_ctx_hdr,
    output logic [                     1:0] ctx_ing_seg_valid,
    input  logic [                     1:0] ing_ctx_seg_ready,
    output logic [      2*$bits(seg_t)-1:0] ctx_ing_seg,
    output logic [                     1:0] ctx_eg_hdr_valid,
    input  logic [                     1:0] eg_ctx_hdr_ready,
    output logic [   2*$bits(eg_hdr_t)-1:0] ctx_eg_hdr,
    output logic [                     2:0] ctx_twk_req_valid,
    input  logic [                     2:0] twk_ctx_req_ready,
    output logic [3*$bits(tweak_req_t)-1:0] ctx_twk_req,
    input  logic                            twk_ctx_setup_done,
    input  logic [                CtxW-1:0] twk_ctx_setup_ctx,
    input  logic [                     1:0] eg_ctx_free_valid,
    input  logic [              2*CtxW-1:0] eg_ctx_free_ctx,
    input  logic [                CtxW-1:0] reg_ctx_sel,
    output logic                            ctx_reg_busy,
    output logic                            ctx_reg_dir,
    output logic                            ctx_reg_pending,
    output logic                            ctx_reg_refuse_valid,
    output logic [                     1:0] ctx_reg_refuse_cause,
    output logic [                CtxW-1:0] ctx_reg_refuse_ctx,
    output logic [                     2:0] ctx_reg_err_valid,
    output logic [  3*$bits(err_rpt_t)-1:0] ctx_reg_err
);

  assign cfg_num_ctx = 16'(NumCtx);
  assign cfg_num_ns  = 16'(NumNs);

  // The segment qualifier that sj_top places between the units
  logic [1:0] ctx_ing_seg_offer;
  logic [1:0] ctx_ing_seg_hdr_wait;

  assign ctx_ing_seg_valid = ctx_ing_seg_offer &
      (~ctx_ing_seg_hdr_wait | (ctx_eg_hdr_valid & eg_ctx_hdr_ready));

  sj_ctx #(
      .NumCtx(NumCtx),
      .NumNs (NumNs)
  ) u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_valid          (desc_valid),
      .desc_ready          (desc_ready),
      .desc                (desc),
      .ctx_scope_ns        (ctx_scope_ns),
      .scope_ctx_entry     (scope_ctx_entry),
      .ing_ctx_hdr_valid   (ing_ctx_hdr_valid),
      .ctx_ing_hdr_ready   (ctx_ing_hdr_ready),
      .ing_ctx_hdr         (ing_ctx_hdr),
      .ctx_ing_seg_offer   (ctx_ing_seg_offer),
      .ctx_ing_seg_hdr_wait(ctx_ing_seg_hdr_wait),
      .ing_ctx_seg_ready   (ing_ctx_seg_ready),
      .ctx_ing_seg         (ctx_ing_seg),
      .ctx_eg_hdr_valid    (ctx_eg_hdr_valid),
      .eg_ctx_hdr_ready    (eg_ctx_hdr_ready),
      .ctx_eg_hdr          (ctx_eg_hdr),
      .ctx_twk_req_valid   (ctx_twk_req_valid),
      .twk_ctx_req_ready   (twk_ctx_req_ready),
      .ctx_twk_req         (ctx_twk_req),
      .twk_ctx_setup_done  (twk_ctx_setup_done),
      .twk_ctx_setup_ctx   (twk_ctx_setup_ctx),
      .eg_ctx_free_valid   (eg_ctx_free_valid),
      .eg_ctx_free_ctx     (eg_ctx_free_ctx),
      .reg_ctx_sel         (reg_ctx_sel),
      .ctx_reg_busy        (ctx_reg_busy),
      .ctx_reg_dir         (ctx_reg_dir),
      .ctx_reg_pending     (ctx_reg_pending),
      .ctx_reg_refuse_valid(ctx_reg_refuse_valid),
      .ctx_reg_refuse_cause(ctx_reg_refuse_cause),
      .ctx_reg_refuse_ctx  (ctx_reg_refuse_ctx),
      .ctx_reg_err_valid   (ctx_reg_err_valid),
      .ctx_reg_err         (ctx_reg_err)
  );

endmodule
