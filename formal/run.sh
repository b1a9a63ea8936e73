#!/bin/bash
# Runs the SymbiYosys jobs under formal/ and fails unless every task run passes
set -u
build=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
skip=" ${FORMAL_SKIP:-} "
mkdir -p "$build"

# Default tasks of a job: those in the default group, or every task when no
# task names that group
default_tasks() {
  awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
       in_tasks && NF { all = all " " $1; for (i = 2; i <= NF; i++) if ($i == "default") grouped = grouped " " $1 }
       END { print (grouped != "" ? grouped : all) }' "$1"
}

failed=0
for sby_file in formal/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  log="$build/$name.log"

  defaults=$(default_tasks "$sby_file")
  tasks=()
  for task in $defaults; do
    if [[ "$skip" == *" $name:$task "* ]]; then
      echo "SKIP $name $task"
    else
      tasks+=("$task")
    fi
  done
  if [ -n "$defaults" ] && [ ${#tasks[@]} -eq 0 ]; then
    continue
  fi

  start=$(date +%s)
  sby -f -j "$jobs" --prefix "$build/$name" "$sby_file" "${tasks[@]}" > "$log" 2>&1
  status=$?
  grep -E '\] DONE \(' "$log" | sed -e 's/^SBY [0-9:]* \[//' -e 's/\] DONE / /'
  echo "$name took $(($(date +%s) - start)) s"
  if [ "$status" -ne 0 ]; then
    echo "FAIL $name, see $log"
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "FAIL formal"
  exit 1
fi
echo "PASS formal"
