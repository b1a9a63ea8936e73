#!/usr/bin/env bash
# Runs every unit and top-level test, TEST_JOBS at a time (nproc by default),
# then prints one summary line. Tests named in dv/known_issues.txt still run;
# their failures are listed but do not fail the run. With COVERAGE set, every
# test also writes its coverage to $BUILD/data/<name>.dat.
set -u
build=${BUILD:-build}

if [ "${1:-}" = one ]; then
  name=$2; shift 2
  log=$build/logs/$name.log
  extra=()
  [ -n "${COVERAGE:-}" ] && extra=("+verilator+coverage+file+$build/data/$name.dat")
  timeout 600 "$@" +verilator+seed+1 +verilator+rand+reset+2 "${extra[@]}" > "$log" 2>&1
  echo $? > "$build/logs/$name.status"
  exit 0
fi

mkdir -p "$build/logs"
rm -f "$build"/logs/*.status
if [ -n "${COVERAGE:-}" ]; then
  mkdir -p "$build/data"
  rm -f "$build"/data/*.dat
fi

# Top-level tests go first, being the longest
list=()
for t in $TOP_TESTS; do
  b=${t%%:*}; n=${t#*:}
  list+=("top-$b-$n $build/top_$b/Vtb +test=$n")
done
for u in $UNIT_TESTS; do
  list+=("unit-$u $build/unit/$u/Vtb")
done
printf '%s\n' "${list[@]}" | xargs -P "${TEST_JOBS:-$(nproc)}" -L 1 bash "$0" one

known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk '{print $1}')
passed=0; failed=0; known_failed=0
for entry in "${list[@]}"; do
  name=${entry%% *}
  log=$build/logs/$name.log
  status=$(cat "$build/logs/$name.status" 2>/dev/null || echo missing)
  if [ "$status" = 0 ]; then
    echo "PASS $name"; passed=$((passed + 1))
  elif grep -qx "$name" <<< "$known"; then
    echo "KNOWN-FAIL $name"; known_failed=$((known_failed + 1))
  else
    [ "$status" = 124 ] && status="time-out"
    echo "FAIL $name (status $status, log $log)"; tail -5 "$log"; failed=$((failed + 1))
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
