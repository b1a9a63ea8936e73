[tasks]
prove proofs default
cover covers default
control controls default
prove_package proofs

[options]
proofs: mode prove
proofs: depth 3
covers: mode cover
covers: depth 30
controls: mode bmc
controls: depth 24
controls: expect fail
timeout 600
prove_package: timeout 1800

[engines]
proofs: smtbmc bitwuzla
covers: smtbmc yices
controls: abc bmc3

[script]
!sed -f sj_pkg_narrow.sed sj_pkg.sv > sj_pkg_fv.sv
!test "$(grep -c -e 'BlockIdxW = 7;' -e 'IoBytesW = 12;' -e 'UnitBytesW = 12;' sj_pkg_fv.sv)" = 3
# The control copy lets an I/O that ends right at its last unit's held block
# through, which splits the stealing pair. It runs without helpers, so the
# bug must show in the contract.
controls: !sed -e 's/rem_end >= held_last_q;/rem_end > held_last_q;/' sj_ctx_intake.sv > sj_ctx_intake_bug.sv
controls: !test "$(grep -c 'rem_end > held_last_q;' sj_ctx_intake_bug.sv)" = 1
prove: read_slang -I . --top sj_intake_fv sj_pkg_fv.sv sj_ctx_intake.sv sj_plan_contract.sv sj_intake_fv.sv
prove_package: read_slang -I . --top sj_intake_fv sj_pkg.sv sj_ctx_intake.sv sj_plan_contract.sv sj_intake_fv.sv
covers: read_slang -G Helpers=0 -I . --top sj_intake_fv sj_pkg_fv.sv sj_ctx_intake.sv sj_plan_contract.sv sj_intake_fv.sv
controls: read_slang -G Helpers=0 -I . --top sj_intake_fv sj_pkg_fv.sv sj_ctx_intake_bug.sv sj_plan_contract.sv sj_intake_fv.sv
prep -top sj_intake_fv

[files]
formal/intake/sj_pkg_narrow.sed
rtl/sj_pkg.sv
rtl/ctx/sj_ctx_intake.sv
rtl/chk/sj_contract.svh
rtl/chk/sj_plan_contract.sv
formal/intake/sj_intake_fv.sv
