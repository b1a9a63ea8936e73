rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/common/sj_ready_skid.sv
rtl/aes/sj_aes_pkg.sv
-f dv/common/sj_aes_lane.f
rtl/scope/sj_scope.sv
rtl/common/sj_gf128_mul.sv
rtl/tweak/sj_alpha_pow_table.sv
rtl/tweak/sj_tweak_jump.sv
rtl/tweak/sj_tweak_queue.sv
rtl/tweak/sj_tweak_gen.sv
rtl/chk/sj_fifo_chk.sv
rtl/chk/sj_skid_chk.sv
rtl/chk/sj_ready_skid_chk.sv
rtl/chk/sj_skid_order_chk.sv
rtl/chk/sj_ready_skid_order_chk.sv
rtl/chk/sj_lane_ctl_chk.sv
rtl/chk/sj_scope_chk.sv
rtl/chk/sj_gf128_mul_chk.sv
rtl/chk/sj_tweak_jump_chk.sv
rtl/chk/sj_tweak_queue_chk.sv
rtl/chk/sj_tweak_gen_chk.sv
dv/unit/tweak/sj_tweak_tb.sv
--top-module sj_tweak_tb
