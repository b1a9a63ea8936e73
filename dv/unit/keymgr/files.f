rtl/sj_pkg.sv
rtl/aes/sj_aes_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/aes/sj_aes_field_inv.sv
rtl/aes/sj_aes_sbox.sv
rtl/aes/sj_aes_inv_sbox.sv
rtl/aes/sj_lane_ctl.sv
rtl/aes/sj_aes_enc_round.sv
rtl/aes/sj_aes_dec_round.sv
rtl/aes/sj_aes_lane.sv
rtl/keymgr/sj_keymgr_port.sv
rtl/keymgr/sj_keymgr_unwrap.sv
rtl/keymgr/sj_keymgr.sv
rtl/chk/sj_keymgr_chk.sv
rtl/chk/sj_keymgr_port_chk.sv
rtl/chk/sj_aes_round_chk.sv
rtl/chk/sj_lane_ctl_chk.sv
dv/unit/keymgr/sj_keymgr_tb.sv
--top-module sj_keymgr_tb
