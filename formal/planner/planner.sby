[tasks]
bmc default
cover default
control default

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 14
control: mode bmc
control: depth 12
control: skip 7
control: expect fail
# Frame 8 of the bmc task alone takes about 20 minutes
bmc: timeout 2700
cover: timeout 900
control: timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices
control: smtbmc yices

[script]
# Short package, as in every unit job, so the contracts compose
!sed -f common/sj_pkg_short.sed rtl/sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# The control task drops the hold mark of a segment in a copy of the
# segment builder and must fail. A hold segment leaves at step 7 at the
# earliest, so the steps before it are not checked again.
control: !sed -e 's/seg.hold       = held_here;/seg.hold       = 1'"'"'b0;/' rtl/ctx/sj_planner_seg.sv > sj_planner_seg_fv.sv
control: !test "$(grep -c "seg.hold       = 1'b0;" sj_planner_seg_fv.sv)" = 1
bmc: !cp rtl/ctx/sj_planner_seg.sv sj_planner_seg_fv.sv
cover: !cp rtl/ctx/sj_planner_seg.sv sj_planner_seg_fv.sv
read_slang -I rtl/chk --top sj_planner_fv sj_pkg_fv.sv rtl/common/sj_skid.sv rtl/common/sj_ready_skid.sv rtl/common/sj_head_fifo.sv rtl/common/sj_fifo.sv rtl/common/sj_ram_1r1w.sv rtl/common/sj_rec_wbuf.sv sj_planner_seg_fv.sv rtl/ctx/sj_planner_count.sv rtl/ctx/sj_planner.sv rtl/chk/sj_hdr_contract.sv rtl/chk/sj_seg_contract.sv rtl/chk/sj_eg_hdr_contract.sv planner/sj_planner_fv.sv
prep -top sj_planner_fv
memory_map
opt -fast

[files]
rtl
common formal/common
planner formal/planner
