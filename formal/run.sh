#!/bin/bash
# Runs the SymbiYosys jobs under formal/ and fails unless every task run passes
set -u
build=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
skip=" ${FORMAL_SKIP:-} "
mkdir -p "$build"

# The planner's bounded proof is one task of about 20 minutes that leaves
# the second engine idle, so the planner job runs in the background beside
# the jobs that follow egress. It waits for egress, because the egress
# job's two-lane proof is its longest task and has a wall-clock limit.
beside=planner
after=egress

# Default tasks of a job: those in the default group, or every task when no
# task names that group
default_tasks() {
  awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
       in_tasks && NF { all = all " " $1; for (i = 2; i <= NF; i++) if ($i == "default") grouped = grouped " " $1 }
       END { print (grouped != "" ? grouped : all) }' "$1"
}

# Runs the default tasks of a job that FORMAL_SKIP leaves, prints a line per
# task and the job's wall time, and fails when sby fails
run_job() {
  local sby_file=$1 name log start status task defaults tasks=()
  name=$(basename "$sby_file" .sby)
  log="$build/$name.log"
  defaults=$(default_tasks "$sby_file")
  for task in $defaults; do
    if [[ "$skip" == *" $name:$task "* ]]; then
      echo "SKIP $name $task"
    else
      tasks+=("$task")
    fi
  done
  if [ -n "$defaults" ] && [ ${#tasks[@]} -eq 0 ]; then
    return 0
  fi

  start=$(date +%s)
  sby -f -j "$jobs" --prefix "$build/$name" "$sby_file" "${tasks[@]}" > "$log" 2>&1
  status=$?
  grep -E '\] DONE \(' "$log" | sed -e 's/^SBY [0-9:]* \[//' -e 's/\] DONE / /'
  echo "$name took $(($(date +%s) - start)) s"
  if [ "$status" -ne 0 ]; then
    echo "FAIL $name, see $log"
    return 1
  fi
}

# Background job, its lines kept until the end
beside_pid=
start_beside() {
  [ -n "$beside_pid" ] && return
  run_job "formal/$beside/$beside.sby" > "$build/$beside.lines" 2>&1 &
  beside_pid=$!
}

failed=0
for sby_file in formal/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  [ "$name" = "$beside" ] && continue
  run_job "$sby_file" || failed=1
  [ "$name" = "$after" ] && start_beside
done

# The planner runs alone when there is no egress job
if [ -f "formal/$beside/$beside.sby" ]; then
  start_beside
  wait "$beside_pid" || failed=1
  cat "$build/$beside.lines"
fi

if [ "$failed" -ne 0 ]; then
  echo "FAIL formal"
  exit 1
fi
echo "PASS formal"
