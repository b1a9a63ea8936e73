[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top sj_ready_skid_fv sj_ready_skid.sv sj_ready_skid_fv.sv
prep -top sj_ready_skid_fv

[files]
rtl/common/sj_ready_skid.sv
formal/ready_skid/sj_ready_skid_fv.sv
