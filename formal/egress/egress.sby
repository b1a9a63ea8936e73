[tasks]
base default
frame_pointers step default
frame_store step default
frame_chain step default
frame_bytes step default
frame_header step default
frame_ends step default
frame_group step default
frame_pack step default
frame_fifo step default
frame_headers step default
frame_beats step default
frame_skid_end step default
frame_order step default
frame_track step default
frame_track_chunk step default
frame_credits step default
frame_contracts step default
frame_chunks step default
frame_early step default
data_window step default
data_ram step default
data_slot_fail step default
data_group step default
data_acc step default
data_beats step default
data_track step default
data_stall step default
ports default
cover default
control default
bmc_l2 two_lanes default
cover_l2 two_lanes covers_l2 default
cover_ram_l2 two_lanes covers_l2
control_l2 two_lanes default

[options]
base: mode bmc
base: depth 3
step: mode bmc
step: depth 2
ports: mode bmc
ports: depth 1
cover: mode cover
cover: depth 18
control: mode bmc
control: depth 12
control: expect fail
bmc_l2: mode bmc
bmc_l2: depth 7
covers_l2: mode cover
cover_l2: depth 10
cover_ram_l2: depth 18
control_l2: mode bmc
control_l2: depth 12
control_l2: expect fail
# sby counts the limit from the start of the job, and the tasks ahead of
# bmc_l2 once took 647 s of it
timeout 1800

[engines]
smtbmc bitwuzla

[script]
!sed -f sj_pkg_short.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# At two lanes a window of 8 pieces would hold all 8 credits and the RAM
# path would never be used, so those tasks run with 16
two_lanes: !sed -i -e 's/EgressDepth = 8;/EgressDepth = 16;/' sj_pkg_fv.sv
two_lanes: !test "$(grep -c 'EgressDepth = 16;' sj_pkg_fv.sv)" = 1
# The control copy holds back the first piece after reset until the second
# has passed, and must fail
control: !sed -f sj_egress_swap.sed sj_egress.sv > sj_egress_swap.sv
control: !test "$(grep -c -e '(swap_count)' -e '(swap_pieces)' -e 'held_q <= in_pieces' sj_egress_swap.sv)" = 3
# The two-lane control copy swaps the buffer slots of the pieces of a cycle
control_l2: !sed -e 's/in_pieces\[slot\] = /in_pieces[Lanes-1-slot] = /' sj_egress.sv > sj_egress_swap.sv
control_l2: !test "$(grep -c 'in_pieces\[Lanes-1-slot\] = ' sj_egress_swap.sv)" = 1
base: read_slang -I . -G Mode=0 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_pointers: read_slang -I . -G Mode=2 -G Pick=0 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_store: read_slang -I . -G Mode=2 -G Pick=1 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_chain: read_slang -I . -G Mode=2 -G Pick=2 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_bytes: read_slang -I . -G Mode=2 -G Pick=3 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_header: read_slang -I . -G Mode=2 -G Pick=4 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_ends: read_slang -I . -G Mode=2 -G Pick=5 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_group: read_slang -I . -G Mode=2 -G Pick=6 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_pack: read_slang -I . -G Mode=2 -G Pick=7 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_fifo: read_slang -I . -G Mode=2 -G Pick=8 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_headers: read_slang -I . -G Mode=2 -G Pick=9 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_beats: read_slang -I . -G Mode=2 -G Pick=10 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_skid_end: read_slang -I . -G Mode=2 -G Pick=11 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_order: read_slang -I . -G Mode=2 -G Pick=12 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_track: read_slang -I . -G Mode=2 -G Pick=13 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_track_chunk: read_slang -I . -G Mode=2 -G Pick=14 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_credits: read_slang -I . -G Mode=2 -G Pick=15 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_contracts: read_slang -I . -G Mode=2 -G Pick=16 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_chunks: read_slang -I . -G Mode=2 -G Pick=17 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
frame_early: read_slang -I . -G Mode=2 -G Pick=18 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_window: read_slang -I . -G Mode=3 -G Pick=0 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_ram: read_slang -I . -G Mode=3 -G Pick=1 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_slot_fail: read_slang -I . -G Mode=3 -G Pick=2 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_group: read_slang -I . -G Mode=3 -G Pick=3 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_acc: read_slang -I . -G Mode=3 -G Pick=4 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_beats: read_slang -I . -G Mode=3 -G Pick=5 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_track: read_slang -I . -G Mode=3 -G Pick=6 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
data_stall: read_slang -I . -G Mode=3 -G Pick=7 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
ports: read_slang -I . -G Mode=4 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
cover: read_slang -I . -G Mode=1 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
control: read_slang -I . -G Mode=1 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress_swap.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
bmc_l2: read_slang -I . -G Mode=1 -G Lanes=2 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
covers_l2: read_slang -I . -G Mode=1 -G Lanes=2 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
control_l2: read_slang -I . -G Mode=1 -G Lanes=2 --top sj_egress_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_fifo.sv sj_skid.sv sj_egress_merge.sv sj_egress_buf.sv sj_egress_pack.sv sj_egress_swap.sv sj_credit_contract.sv sj_piece_contract.sv sj_recomb_contract.sv sj_parked_shadow.sv sj_cm_contract.sv sj_eg_hdr_contract.sv sj_eg_chunk_contract.sv sj_egress_fv.sv
prep -top sj_egress_fv
# The tracked byte leaves through the RAM only from step 14, so the default
# cover leaves those two covers to cover_ram_l2
cover_l2: chformal -cover -remove sj_egress_fv/ram_piece_out sj_egress_fv/hard_case_out
memory_map
opt -fast

[files]
rtl/sj_pkg.sv
formal/common/sj_pkg_short.sed
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_fifo.sv
rtl/common/sj_skid.sv
rtl/egress/sj_egress_merge.sv
rtl/egress/sj_egress_buf.sv
rtl/egress/sj_egress_pack.sv
rtl/egress/sj_egress.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_credit_contract.sv
rtl/chk/sj_piece_contract.sv
rtl/chk/sj_recomb_contract.sv
rtl/chk/sj_cm_contract.sv
rtl/chk/sj_parked_shadow.sv
rtl/chk/sj_eg_hdr_contract.sv
rtl/chk/sj_eg_chunk_contract.sv
formal/egress/sj_egress_swap.sed
formal/egress/sj_egress_fv.sv
