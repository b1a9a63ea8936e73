-GLanes=1
-GNumCtx=64
-GTweakSlot=1
rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/common/sj_rec_wbuf.sv
rtl/ingress/sj_ing_port.sv
rtl/ingress/sj_ing_cbuf.sv
rtl/ingress/sj_repack.sv
rtl/ingress/sj_ingress.sv
rtl/chk/sj_fifo_chk.sv
rtl/chk/sj_skid_chk.sv
rtl/chk/sj_rec_wbuf_chk.sv
rtl/chk/sj_ing_port_chk.sv
rtl/chk/sj_ing_cbuf_chk.sv
rtl/chk/sj_repack_chk.sv
rtl/chk/sj_ingress_chk.sv
--top-module sj_ingress
