rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/egress/sj_egress_merge.sv
rtl/egress/sj_egress_buf.sv
rtl/egress/sj_egress_pack.sv
rtl/egress/sj_egress.sv
rtl/chk/sj_fifo_chk.sv
rtl/chk/sj_skid_chk.sv
rtl/chk/sj_egress_buf_chk.sv
rtl/chk/sj_egress_pack_chk.sv
rtl/chk/sj_egress_chk.sv
--top-module sj_egress
