[tasks]
prove default
cover default
control default

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
control: mode bmc
control: depth 16
control: expect fail
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices
control: smtbmc yices

[script]
!sed -f sj_pkg_short.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# The control task drops the held block's fail flag from the pair in a copy
# of the unit and must fail
control: !sed -e 's/assign join_fail = !read_found_q || held.fail || read_fail_q;/assign join_fail = !read_found_q || read_fail_q;/' sj_cts.sv > sj_cts_bug.sv
control: !test "$(grep -c 'assign join_fail = !read_found_q || read_fail_q;' sj_cts_bug.sv)" = 1
prove: read_slang -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
cover: read_slang -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
control: read_slang -G Helpers=0 -I . --top sj_cts_fv sj_pkg_fv.sv sj_ram_1r1w.sv sj_rec_wbuf.sv sj_cts_bug.sv sj_recomb_contract.sv sj_cm_contract.sv sj_cts_fv.sv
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
rtl/chk/sj_recomb_contract.sv
rtl/chk/sj_cm_contract.sv
formal/cts/sj_cts_fv.sv
