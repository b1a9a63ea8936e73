[tasks]
prove one_lane proofs default
prove_l2 two_lanes proofs default
cover one_lane covers default
cover_l2 two_lanes covers default
control controls default
control_early controls default

[options]
proofs: mode prove
proofs: depth 3
covers: mode cover
covers: depth 24
controls: mode bmc
controls: depth 16
controls: expect fail
timeout 300

[engines]
proofs: smtbmc yices
covers: smtbmc yices
controls: smtbmc yices

[script]
!sed -f sj_pkg_short.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# The control tasks plant one bug each in a copy of the unit and must fail.
# One drops the held block's fail flag from the pair, the other raises the
# offer in the cycle the tail is read, before the pair is joined.
control: !sed -e 's/assign join_fail = !read_found_q || held.fail || read_fail_q;/assign join_fail = !read_found_q || read_fail_q;/' sj_cts.sv > sj_cts_bug.sv
control: !test "$(grep -c 'assign join_fail = !read_found_q || read_fail_q;' sj_cts_bug.sv)" = 1
one_lane: read_slang -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts.sv sj_piece_contract.sv sj_recomb_issue_contract.sv sj_parked_shadow.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
two_lanes: read_slang -G Lanes=2 -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts.sv sj_piece_contract.sv sj_recomb_issue_contract.sv sj_parked_shadow.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
control_early: !sed -e 's/end else if (read_q) begin/end else if (tail_fire) begin/' sj_cts.sv > sj_cts_bug.sv
control_early: !test "$(grep -c 'end else if (tail_fire) begin' sj_cts_bug.sv)" = 1
controls: read_slang -G Helpers=0 -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts_bug.sv sj_piece_contract.sv sj_recomb_issue_contract.sv sj_parked_shadow.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
prep -top sj_cts_fv
memory_map
opt -fast

[files]
formal/common/sj_pkg_short.sed
rtl/sj_pkg.sv
rtl/common/sj_ram_1r1w.sv
rtl/common/sj_rec_wbuf.sv
rtl/cts/sj_cts.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_piece_contract.sv
rtl/chk/sj_recomb_issue_contract.sv
rtl/chk/sj_parked_shadow.sv
rtl/chk/sj_recomb_contract.sv
rtl/chk/sj_cm_contract.sv
formal/cts/sj_cts_fv.sv
