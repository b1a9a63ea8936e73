rtl/aes/sj_aes_field_inv.sv
rtl/aes/sj_aes_sbox.sv
rtl/aes/sj_aes_inv_sbox.sv
rtl/aes/sj_lane_ctl.sv
rtl/aes/sj_aes_key_step.sv
rtl/aes/sj_aes_enc_round.sv
rtl/aes/sj_aes_dec_round.sv
rtl/aes/sj_aes_lane.sv
