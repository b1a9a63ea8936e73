rtl/sj_pkg.sv
rtl/aes/sj_aes_pkg.sv
rtl/aes/sj_aes_field_inv.sv
rtl/aes/sj_aes_sbox.sv
rtl/aes/sj_aes_inv_sbox.sv
rtl/aes/sj_lane_ctl.sv
rtl/aes/sj_aes_enc_round.sv
rtl/aes/sj_aes_dec_round.sv
rtl/aes/sj_aes_lane.sv
rtl/chk/sj_lane_ctl_chk.sv
rtl/chk/sj_aes_round_chk.sv
dv/common/sj_aes_lane_tb.sv
--top-module sj_aes_lane_tb
-GInverse=0
