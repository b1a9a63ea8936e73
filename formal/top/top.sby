[tasks]
zeroize default
order default
cover

[options]
zeroize: mode prove
order: mode bmc
order: depth 80
order: timeout 300
cover: mode cover
cover: depth 90

[engines]
zeroize: abc pdr
order: abc bmc3
cover: smtbmc yices

[script]
zeroize: read_slang -G CheckOrder=0 -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv rtl/sj_pkg.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_enc_lane.sv top/sj_aes_dec_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv rtl/sj_top.sv top/sj_top_fv.sv
order: read_slang -G CheckZeroize=0 -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv rtl/sj_pkg.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_enc_lane.sv top/sj_aes_dec_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv rtl/sj_top.sv top/sj_top_fv.sv
cover: read_slang -y rtl/common -y rtl/aes -y rtl/ctx -y rtl/egress -y rtl/ingress -y rtl/keymgr -y rtl/scope -y rtl/seq -y rtl/cts -y rtl/tweak --top sj_top_fv rtl/sj_pkg.sv rtl/aes/sj_aes_pkg.sv top/sj_fv_pkg.sv top/sj_aes_enc_lane.sv top/sj_aes_dec_lane.sv top/sj_regs.sv top/sj_keymgr_unwrap.sv rtl/sj_top.sv top/sj_top_fv.sv
setundef -anyseq
prep -top sj_top_fv
memory_map
opt -fast

[files]
rtl
top formal/top
