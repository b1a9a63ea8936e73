[tasks]
depth1 prove
depth3 prove
depth4 prove
depth16 prove
depth3_cover cover
depth4_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth1: read_slang -G Depth=1 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
depth3: read_slang -G Depth=3 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
depth3_cover: read_slang -G Depth=3 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
depth4: read_slang -G Depth=4 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
depth4_cover: read_slang -G Depth=4 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
depth16: read_slang -G Depth=16 --top sj_head_fifo_fv sj_head_fifo.sv sj_track_fv.sv sj_head_fifo_fv.sv
prep -top sj_head_fifo_fv

[files]
rtl/common/sj_head_fifo.sv
formal/common/sj_track_fv.sv
formal/head_fifo/sj_head_fifo_fv.sv
