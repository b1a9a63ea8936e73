[tasks]
prove default
prove_byte default
cover default
control default
induct
prove2
cover2

[options]
prove: mode prove
prove: depth 2
prove_byte: mode bmc
prove_byte: depth 7
cover: mode cover
cover: depth 16
control: mode bmc
control: depth 14
control: expect fail
induct: mode prove
induct: depth 2
prove2: mode bmc
prove2: depth 5
cover2: mode cover
cover2: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
prove_byte: smtbmc bitwuzla
induct: smtbmc bitwuzla
cover: smtbmc yices
control: smtbmc bitwuzla
prove2: abc bmc3
cover2: smtbmc yices

[script]
!sed -f sj_pkg_short.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# The control task swaps the first two bytes of every piece in a copy of the
# repacker and must fail
control: !sed -e 's/out_in.piece\[i\].data = stream\[BlockW\*i+:BlockW\];/out_in.piece[i].data = {stream[BlockW*i+16+:BlockW-16], stream[BlockW*i+:8], stream[BlockW*i+8+:8]};/' sj_repack.sv > sj_repack_swap.sv
control: !test "$(grep -c 'stream\[BlockW\*i+:8\], stream\[BlockW\*i+8+:8\]' sj_repack_swap.sv)" = 1
# The two-lane tasks are not default tasks, for their run time
prove2: read_slang -G Lanes=2 --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
cover2: read_slang -G Lanes=2 --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
prove_byte: read_slang --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
cover: read_slang --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
induct: read_slang -G Helpers=1 --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
prove: read_slang -G Helpers=1 -G ByteHelpers=0 --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
control: read_slang --top sj_repack_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_skid.sv sj_rec_wbuf.sv sj_repack_swap.sv sj_window_contract.sv sj_group_contract.sv sj_seg_contract.sv sj_repack_fv.sv
prep -top sj_repack_fv
# The tracked byte is checked by BMC in a task of its own. The prove task
# takes everything else by induction, with the helpers that do not follow
# the byte.
prove: chformal -assert -remove sj_repack_fv/no_stray_byte sj_repack_fv/byte_*
prove_byte: chformal -assert -remove sj_repack_fv/u_group_contract.* sj_repack_fv/pop_within_window sj_repack_fv/open_bytes_are_carried sj_repack_fv/pieces_in_segment_order sj_repack_fv/order_depth
memory_map
opt -fast

[files]
rtl/sj_pkg.sv
formal/common/sj_pkg_short.sed
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_skid.sv
rtl/common/sj_rec_wbuf.sv
rtl/ingress/sj_repack.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_window_contract.sv
rtl/chk/sj_group_contract.sv
rtl/chk/sj_seg_contract.sv
formal/repack/sj_repack_fv.sv
