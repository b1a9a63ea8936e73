rtl/sj_pkg.sv
rtl/aes/sj_aes_pkg.sv
-f dv/common/sj_aes_lane.f
rtl/chk/sj_lane_ctl_chk.sv
rtl/chk/sj_aes_round_chk.sv
dv/common/sj_aes_lane_tb.sv
--top-module sj_aes_lane_tb
-GInverse=0
