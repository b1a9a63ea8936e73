[tasks]
entries2 prove
entries3 prove
cover reach
late2 prove
late3 prove
late_cover reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
entries2: read_slang -G Entries=2 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
entries3: read_slang -G Entries=3 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
cover: read_slang -G Entries=2 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
late2: read_slang -G Entries=2 -G LateHitSelect=1 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
late3: read_slang -G Entries=3 -G LateHitSelect=1 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
late_cover: read_slang -G Entries=2 -G LateHitSelect=1 --top sj_rec_wbuf_fv sj_pkg.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_rec_wbuf_fv.sv
prep -top sj_rec_wbuf_fv

[files]
rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_rec_wbuf.sv
formal/rec_wbuf/sj_rec_wbuf_fv.sv
