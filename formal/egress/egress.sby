[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top sj_egress_fv sj_pkg.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_egress_fv.sv
prep -top sj_egress_fv
memory_map
opt -fast

[files]
rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/egress/sj_egress_merge.sv
rtl/egress/sj_egress_buf.sv
rtl/egress/sj_egress_pack.sv
rtl/egress/sj_egress.sv
formal/egress/sj_egress_fv.sv
