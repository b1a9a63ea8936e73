rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/common/sj_ready_skid.sv
rtl/common/sj_head_fifo.sv
rtl/common/sj_rec_wbuf.sv
rtl/ctx/sj_ctx_intake.sv
rtl/ctx/sj_planner_seg.sv
rtl/ctx/sj_planner_count.sv
rtl/ctx/sj_planner.sv
rtl/ctx/sj_ctx.sv
rtl/chk/sj_fifo_chk.sv
rtl/chk/sj_fifo_order_chk.sv
rtl/chk/sj_skid_chk.sv
rtl/chk/sj_ready_skid_chk.sv
rtl/chk/sj_head_fifo_chk.sv
rtl/chk/sj_ready_skid_order_chk.sv
rtl/chk/sj_rec_wbuf_chk.sv
rtl/chk/sj_planner_chk.sv
rtl/chk/sj_ctx_chk.sv
dv/unit/ctx/tb_ctx.sv
--top-module tb_ctx
