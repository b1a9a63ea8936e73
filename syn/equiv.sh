#!/bin/bash
# Equivalence of modules changed since their units were laid out, against the
# revision that was laid out
set -u
root=$(cd "$(dirname "$0")/.." && pwd)

# The round RTL and the record buffer RTL that the layout table was measured on
base=${ROUND_BASE:-7a0fd394f7fb6f0923a58cb6d0328a111058ede6}
wbuf_base=${WBUF_BASE:-fc23e272a1382763ccdf51e587ae13aa39ff8e87}
rounds=${ROUNDS:-1 2 10 11 14}
out=$(realpath -m "${BUILD:-build}")/equiv
rm -rf "$out"
mkdir -p "$out/base" "$out/wbuf_base"
git -C "$root" archive "$base" rtl | tar -x -C "$out/base" || exit 1
git -C "$root" archive "$wbuf_base" rtl | tar -x -C "$out/wbuf_base" || exit 1

sources() {
  local tree=$1 lane=$2 step=
  [ -f "$tree/rtl/aes/sj_aes_key_step.sv" ] && step=$tree/rtl/aes/sj_aes_key_step.sv
  echo "$tree/rtl/sj_pkg.sv $tree/rtl/aes/sj_aes_pkg.sv $tree/rtl/aes/sj_aes_field_inv.sv" \
    "$tree/rtl/aes/sj_aes_sbox.sv $tree/rtl/aes/sj_aes_inv_sbox.sv $step" \
    "$tree/rtl/aes/sj_aes_${lane}_round.sv"
}

read_side() {
  local tree=$1 lane=$2 round=$3 name=$4
  echo "read_slang $(sources "$tree" "$lane") --top sj_aes_${lane}_round -G Round=$round"
  echo "hierarchy -check -top sj_aes_${lane}_round; proc; flatten; opt_clean"
  echo "rename sj_aes_${lane}_round $name; design -stash $name"
}

read_wbuf() {
  local tree=$1 name=$2 params=$3
  echo "read_slang $params --top sj_rec_wbuf $tree/rtl/sj_pkg.sv $tree/rtl/common/sj_ram_1r1w.sv" \
    "$tree/rtl/common/sj_rec_wbuf.sv"
  echo "hierarchy -top sj_rec_wbuf; proc; flatten; memory -nomap; opt_clean"
  echo "rename sj_rec_wbuf $name; design -stash $name"
}

# Yosys must succeed and leave no unproven cell
verdict() {
  local status=$1 name=$2 log=$3
  if [ "$status" -eq 0 ] && grep -q ' 0 are unproven' "$log"; then
    echo "PASS $name $(grep -o '[0-9]* are proven' "$log")"
  else
    echo "FAIL $name, see $log"
    failed=1
  fi
}

failed=0
for lane in enc dec; do
  for round in $rounds; do
    log=$out/${lane}_$round.log

    # Before the key step had its own module, one sub_q held the key size
    # flag, SubWord, the key window and the state, in that order. Where the
    # names do not match, equiv_add -try adds nothing and the proof fails.
    yosys -q -l "$log" -p "
      $(read_side "$out/base" $lane $round gold)
      $(read_side "$root" $lane $round gate)
      design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
      equiv_make gold gate equiv; hierarchy -top equiv
      cd equiv
      equiv_add -try sub_q_gold[416:128] u_key_step.sub_q_gate
      equiv_add -try sub_q_gold[127:0] sub_state_q_gate
      cd ..
      equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert" > /dev/null 2>&1
    verdict $? "sj_aes_${lane}_round Round=$round" "$log"
  done
done

# The record buffer's default select, which the sequencer, the stealing unit
# and the repacker use, at their record widths and context counts
for set in "128 64 2" "128 256 2" "20 256 2" "97 8 3" "4 4 2"; do
  read -r width contexts entries <<< "$set"
  log=$out/rec_wbuf_${width}_${contexts}_${entries}.log
  params="-G Width=$width -G NumCtx=$contexts -G Entries=$entries"
  yosys -q -l "$log" -p "
    $(read_wbuf "$out/wbuf_base" gold "$params")
    $(read_wbuf "$root" gate "$params")
    design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
    memory_map; async2sync; opt_clean
    equiv_make gold gate equiv; hierarchy -top equiv
    equiv_simple -seq 2; equiv_induct; equiv_status -assert" > /dev/null 2>&1
  verdict $? "sj_rec_wbuf Width=$width NumCtx=$contexts Entries=$entries" "$log"
done
exit $failed
