#!/bin/bash
# Lay out each unit with the OpenROAD flow, one after another, and collect
# the sign-off figures. Usage: pnr.sh WORK_DIR UNIT[:VARIANT][@BUILD]...
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
shift
[[ -n ${PNR_PATHS_ONLY:-} ]] || : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
case "$work/" in
  "$root"/build/*) ;;
  "$root"/*)
    echo "pnr: the work folder must be outside the repository" >&2
    exit 1
    ;;
esac
stdcells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

status=0
for spec in "$@"; do
  build=large
  [[ $spec == *@* ]] && build=${spec#*@}
  unit=${spec%@*}
  variant=
  [[ $unit == *:* ]] && variant=${unit#*:}
  unit=${unit%%:*}
  run="$work/${unit}_$build${variant:+_$variant}"
  mkdir -p "$run"
  echo "pnr $spec in $run"
  flow=(make -C "$run" -f "${FLOW_HOME:-}/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    SJ_UNIT="$unit" SJ_BUILD="$build" SJ_VARIANT="$variant" NUM_CORES="${NUM_CORES:-3}")
  # A path from an input port to an output port through no flop gets no time
  # from the half-cycle port budgets, so we look for one on the RTL first
  params=$(printf 'params:\n\t@echo $(VERILOG_TOP_PARAMS)\n' | make -s -f "$root/syn/config.mk" -f - params \
    SJ_UNIT="$unit" SJ_BUILD="$build" SJ_VARIANT="$variant")
  overrides=$(echo $params | xargs -n 2 printf -- '-G%s=%s ')
  if ! (cd "$root" && yosys -q -l "$run/paths.log" -p "read_slang -f rtl/sj_files.f --top $unit \
      $overrides; hierarchy -check -top $unit; proc; flatten; opt_clean; memory_unpack; \
      write_json $run/paths.json") > /dev/null; then
    echo "pnr $spec: the port path check could not read the RTL, see $run/paths.log"
    status=1
    continue
  fi
  exclude=(clk)
  grep -q '"rst_n"' "$run/paths.json" && exclude+=(rst_n)
  if ! python3 "$root/syn/port_paths.py" "$run/paths.json" --top "$unit" --exclude "${exclude[@]}" \
      > "$run/paths.txt"; then
    grep -v '^error' "$run/paths.txt" | tail -n 1
    grep '^error' "$run/paths.txt" | sed 's/ through .*//'
    echo "pnr $spec: FAIL, combinational paths from input to output ports"
    status=1
    continue
  fi
  [[ -n ${PNR_PATHS_ONLY:-} ]] && { echo "pnr $spec: no port to port path"; continue; }

  if ! "${flow[@]}" finish > "$run/flow.log" 2>&1; then
    echo "pnr $spec: flow failed, see $run/flow.log"
    status=1
    continue
  fi
  SJ_REPORT="$run/signoff.txt" "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" \
    > "$run/signoff.log" 2>&1 || status=1
  cat "$run/signoff.txt"

  # Final netlist from unknown state. Every unit takes the reset check, and
  # egress also passes one chunk through its own testbench.
  netlist=$(ls "$run"/results/asap7/*/base/6_final.v)
  python3 "$root/syn/tb/sj_gate_reset.py" "$netlist" "$unit" "$run/gate" || status=1
  if [[ $unit == sj_egress ]]; then
    lanes=2
    [[ $build == small ]] && lanes=1
    iverilog -g2012 -DSJ_LANES=$lanes -o "$run/gate.vvp" -s sj_egress_gate_tb \
      "$root/rtl/sj_pkg.sv" "$root/syn/tb/sj_egress_gate_tb.sv" "$netlist" \
      "$stdcells"/*RVT*.v "$stdcells/empty.v" "$root"/syn/models/*.sv \
      > "$run/gate.log" 2>&1 && vvp -n "$run/gate.vvp" >> "$run/gate.log" 2>&1 || status=1
    tail -n 2 "$run/gate.log"
  fi
done
exit $status
