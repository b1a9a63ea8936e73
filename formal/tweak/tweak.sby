[tasks]
prove proofs default
cover covers default
control controls default

[options]
proofs: mode prove
proofs: depth 14
covers: mode cover
covers: depth 20
controls: mode bmc
controls: depth 20
controls: expect fail
timeout 600

[engines]
proofs: smtbmc bitwuzla
covers: smtbmc yices
controls: abc bmc3

[script]
!sed -f sj_pkg_short.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'LaneLatency = 2;' -e 'EgressDepth = 8;' -e 'ChunkBufBeats = 8;' -e 'EgressHeaderDepth = 4;' -e 'TweakQueueDepth = 4;' -e 'FirstTweakDepth = 2;' -e 'IoBytesW = 14;' sj_pkg_fv.sv)" = 7
# The control copy writes a jumped first tweak with the tweak it had before
# the jump. It runs without helpers, so the bug must show in the contract.
control: !sed -e 's/record_in.rec.tweak  = jump_out_tweak;/record_in.rec.tweak  = first_head.rec.tweak;/' sj_tweak_gen.sv > sj_tweak_gen_bug.sv
control: !test "$(grep -c 'record_in.rec.tweak  = first_head.rec.tweak;' sj_tweak_gen_bug.sv)" = 1
proofs: read_slang -I . --top sj_tweak_gen_fv sj_pkg_fv.sv sj_ready_skid.sv sj_skid.sv sj_ram_1r1w.sv sj_tweak_queue.sv sj_tweak_gen.sv sj_tweak_contract.sv sj_tweak_gen_fv.sv
covers: read_slang -G Helpers=0 -I . --top sj_tweak_gen_fv sj_pkg_fv.sv sj_ready_skid.sv sj_skid.sv sj_ram_1r1w.sv sj_tweak_queue.sv sj_tweak_gen.sv sj_tweak_contract.sv sj_tweak_gen_fv.sv
controls: read_slang -G Helpers=0 -I . --top sj_tweak_gen_fv sj_pkg_fv.sv sj_ready_skid.sv sj_skid.sv sj_ram_1r1w.sv sj_tweak_queue.sv sj_tweak_gen_bug.sv sj_tweak_contract.sv sj_tweak_gen_fv.sv
prep -top sj_tweak_gen_fv
memory_map
opt -fast

[files]
formal/common/sj_pkg_short.sed
rtl/sj_pkg.sv
rtl/common/sj_ready_skid.sv
rtl/common/sj_skid.sv
rtl/common/sj_ram_1r1w.sv
rtl/tweak/sj_tweak_queue.sv
rtl/tweak/sj_tweak_gen.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_tweak_contract.sv
formal/tweak/sj_tweak_gen_fv.sv
