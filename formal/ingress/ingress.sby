[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top sj_ing_port_fv sj_pkg.sv sj_ram_1r1w.sv sj_fifo.sv sj_ing_port.sv sj_ing_cbuf.sv sj_hdr_contract.sv sj_window_contract.sv sj_ing_port_fv.sv
prep -top sj_ing_port_fv
memory_map
opt -fast

[files]
rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/ingress/sj_ing_port.sv
rtl/ingress/sj_ing_cbuf.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_hdr_contract.sv
rtl/chk/sj_window_contract.sv
formal/ingress/sj_ing_port_fv.sv
