rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_rec_wbuf.sv
rtl/cts/sj_cts.sv
rtl/egress/sj_egress_merge.sv
+incdir+rtl/chk
rtl/chk/sj_cts_chk.sv
rtl/chk/sj_parked_shadow.sv
rtl/chk/sj_recomb_contract.sv
rtl/chk/sj_cm_contract.sv
rtl/chk/sj_rec_wbuf_chk.sv
rtl/chk/sj_rec_wbuf_flow_chk.sv
dv/unit/cts/tb_cts.sv
dv/unit/cts/tb_cts_contracts.sv
--top-module tb_cts
