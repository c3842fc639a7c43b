#!/usr/bin/env bash
# Synthesis (make synth) or layout (make pnr) of the large build with the OpenROAD flow.
set -euo pipefail
step=$1
out=$(realpath -m "${2:-build/syn}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
mkdir -p "$out"
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" CTDC_ROOT="$root"
  WORK_HOME="$out" NUM_CORES="$(nproc)")
figures=(clock_period_ps setup_wns_ps setup_tns_ps reg2reg_wns_ps reg2reg_tns_ps in2reg_wns_ps
  in2reg_tns_ps reg2out_wns_ps reg2out_tns_ps in2out_paths hold_wns_ps hold_tns_ps
  reg2reg_hold_wns_ps cells area_um2 macros)

case $step in
  synth)
    "${flow[@]}" synth
    rm -f "$out/timing.txt" "$out/timing.txt.paths"
    "${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" CTDC_REPORT="$out/timing.txt" RUN_LOG_NAME_STEM=ctdc_sta
    cat "$out/timing.txt"

    # CHECKS
    for name in "${figures[@]}"; do
      value=$(awk -v key="$name" '$1 == key { print $2 }' "$out/timing.txt")
      if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        echo "timing report: $name missing or not a number"
        exit 1
      fi
    done
    [ -s "$out/timing.txt.paths" ] || { echo "timing report: path report missing"; exit 1; }
    if awk '$1 == "in2out_paths" && $2 != 0 { bad = 1 } END { exit !bad }' "$out/timing.txt"; then
      echo "timing: combinational path from an input to an output"
      exit 1
    fi
    if awk '$1 == "setup_wns_ps" && $2 < 0 { bad = 1 } END { exit !bad }' "$out/timing.txt"; then
      echo "timing: negative setup slack, worst paths in $out/timing.txt.paths"
      exit 1
    fi
    ;;
  pnr)
    "${flow[@]}"
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
