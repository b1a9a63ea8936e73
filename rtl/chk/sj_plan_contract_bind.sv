// Plan record contract of descriptor intake, asserted in sj_top
bind sj_top sj_plan_contract #(
    .Assume(1'b0),
    .NumCtx(NumCtx),
    .NumNs (NumNs)
) u_plan_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .desc_valid          (desc_valid),
    .desc_ready          (desc_ready),
    .desc                (desc),
    .ctx_scope_ns        (ctx_scope_ns),
    .scope_ctx_entry     (scope_ctx_entry),
    .twk_ctx_setup_done  (twk_ctx_setup_done),
    .twk_ctx_setup_ctx   (twk_ctx_setup_ctx),
    .eg_ctx_free_valid   (eg_ctx_free_valid),
    .eg_ctx_free_ctx     (eg_ctx_free_ctx),
    .intake_plan_busy    (u_ctx.intake_plan_busy),
    .intake_plan_dir     (u_ctx.intake_plan_dir),
    .intake_plan_pending (u_ctx.intake_plan_pending),
    .intake_plan_wr_valid(u_ctx.intake_plan_wr_valid),
    .plan_intake_wr_ready(u_ctx.plan_intake_wr_ready),
    .intake_plan_wr_ctx  (u_ctx.intake_plan_wr_ctx),
    .intake_plan_wr_rec  (u_ctx.intake_plan_wr_rec),
    .desc_age            (),
    .entry_seen          (),
    .rec_expected        (),
    .write_owed          (),
    .write_dir           (),
    .write_ctx           (),
    .write_rec           ()
);
