#!/usr/bin/env bash
# Applies each mutant of a joined unit to a copy of the design and runs its
# test there, several at a time. A mutant is killed when the test fails (a
# mismatch, an assertion or the cycle watchdog). A build error or a time-out
# is no kill and fails the run, as does a survivor that is not waived or a
# stale row. Mutants build like make coverage, one compile job each, so the
# generated files a mutant leaves unchanged come from the compiler cache that
# the coverage builds filled.
# "run.sh check" only checks that every row's old text is on its line.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$(realpath -m "${BUILD:-build}")
build=$out/mutants
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}

# Rows of joined units, oldest first
rows() {
  awk -F'\t' 'NR == FNR { joined[$1] = 1; next } FNR > 1 && ($2 in joined)' \
    "$root/dv/mutants/joined.txt" "$table"
}

# A row whose old text is not on its line is stale. The text may have moved,
# in which case the row takes the new line number, or gone, in which case the
# row leaves the table.
check() {
  local id unit file line old new test current hits status=0
  while IFS=$'\t' read -r id unit file line old new test; do
    current=$(sed -n "${line}p" "$root/$file" 2> /dev/null | sed 's/^[[:space:]]*//')
    [ "$current" = "$old" ] && continue
    hits=$(grep -nxF -- "$old" <(sed 's/^[[:space:]]*//' "$root/$file" 2> /dev/null) | cut -d: -f1 | paste -sd,)
    if [ -z "$hits" ]; then
      echo "STALE $id $file:$line old text is gone, the row must leave the table"
    else
      echo "STALE $id $file:$line old text is now on line $hits, the row's line must be updated"
    fi
    status=1
  done < <(rows)
  return $status
}

one() {
  local id=$1 unit file line old new test work binary args spec status
  IFS=$'\t' read -r _ unit file line old new test < <(grep -P "^$id\t" "$table")
  work=$build/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$work/"
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY

  if [ "${test#unit-}" != "$test" ]; then
    binary=build/cov/unit/${test#unit-}/Vtb
    args="+verilator+seed+1 +verilator+rand+reset+2"
  else
    spec=${test#top-}
    binary=build/cov/top_${spec%%-*}/Vtb
    args="+test=${spec#*-} +verilator+seed+1 +verilator+rand+reset+2"
  fi
  args="$args +verilator+coverage+file+build/coverage.dat"
  if ! make -C "$work" -s "$binary" BUILD=build/cov COVERAGE=1 JOBS=1 > "$work/build.log" 2>&1; then
    echo "BROKEN $id $file:$line (does not build)"; return
  fi
  (cd "$work" && timeout 900 "$binary" $args > run.log 2>&1)
  status=$?
  if [ "$status" = 124 ]; then
    echo "BROKEN $id $file:$line (time-out, no kill)"
  elif [ "$status" != 0 ]; then
    echo "KILLED $id by $test"
  elif grep -qP "^$id\t" "$root/dv/mutants/waived.txt" 2>/dev/null; then
    echo "WAIVED $id $file:$line"
  else
    echo "SURVIVED $id $file:$line against $test"
  fi
  rm -rf "$work/build"
}

case "${1:-}" in
  one) one "$2"; exit 0 ;;
  check) check; exit ;;
esac

mkdir -p "$build"
check > "$build/stale.txt"

# Top-level rows first, being the longest, and one row of each test before
# its repeats, so that no two builds of one testbench run cold side by side
ids=$(rows | awk -F'\t' '{ print (seen[$7]++ > 0) ($7 ~ /^top/ ? 0 : 1), $1 }' | sort -s -k1,1 |
  awk '{ print $2 }' | grep -vxF -f <(awk '{ print $2 }' "$build/stale.txt"))
printf '%s\n' $ids | xargs -P "${MUTANT_JOBS:-$(nproc)}" -n 1 bash "$0" one | cat "$build/stale.txt" - | sort | tee "$build/summary.txt"
killed=$(grep -c '^KILLED' "$build/summary.txt")
survived=$(grep -c '^SURVIVED' "$build/summary.txt")
waived=$(grep -c '^WAIVED' "$build/summary.txt")
broken=$(grep -c '^BROKEN' "$build/summary.txt")
stale=$(grep -c '^STALE' "$build/summary.txt")
echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken, $stale stale"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$stale" -eq 0 ] && [ "$killed" -gt 0 ]
