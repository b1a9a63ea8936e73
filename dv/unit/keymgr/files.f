rtl/sj_pkg.sv
rtl/aes/sj_aes_pkg.sv
rtl/common/sj_ram_1r1w.sv
-f dv/common/sj_aes_lane.f
rtl/keymgr/sj_keymgr_port.sv
rtl/keymgr/sj_keymgr_unwrap.sv
rtl/keymgr/sj_keymgr.sv
rtl/chk/sj_keymgr_chk.sv
rtl/chk/sj_keymgr_port_chk.sv
rtl/chk/sj_aes_round_chk.sv
rtl/chk/sj_lane_ctl_chk.sv
dv/unit/keymgr/sj_keymgr_tb.sv
--top-module sj_keymgr_tb
