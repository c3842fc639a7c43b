#!/usr/bin/env bash
# Synthesis (make synth) or layout (make pnr) with the OpenROAD flow.
set -euo pipefail
step=$1
out=$(realpath -m "${2:-build/syn}")
unit=${3:-}
size=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
mkdir -p "$out"
export TMPDIR=/tmp
cores=${NUM_CORES:-4}
# The detailed router's memory grows with its threads, so ROUTE_CORES can give it fewer.
route_cores=${ROUTE_CORES:-$cores}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" CTDC_ROOT="$root"
  WORK_HOME="$out")
figures=(clock_period_ps setup_wns_ps setup_tns_ps reg2reg_wns_ps reg2reg_tns_ps in2reg_wns_ps
  in2reg_tns_ps reg2out_wns_ps reg2out_tns_ps in2out_paths hold_wns_ps hold_tns_ps
  reg2reg_hold_wns_ps cells area_um2 macros)

# One layout of one unit: the flow through finish, timing at both corners, then the checks.
layout() {
  local unit=$1 size=$2
  local nick=${unit}_$size
  local reports=$out/reports/asap7/$nick/base
  local start=$SECONDS
  rm -f "$reports/ctdc_signoff.txt"
  "${flow[@]}" NUM_CORES="$cores" UNIT="$unit" BUILD_SIZE="$size" grt || return 1
  "${flow[@]}" NUM_CORES="$route_cores" UNIT="$unit" BUILD_SIZE="$size" finish || return 1
  "${flow[@]}" NUM_CORES="$cores" UNIT="$unit" BUILD_SIZE="$size" run RUN_SCRIPT="$root/syn/sta.tcl" \
    CTDC_STAGE=final CTDC_REPORT="$reports/ctdc_signoff.txt" RUN_LOG_NAME_STEM=ctdc_signoff \
    || return 1
  echo "layout $nick: $((SECONDS - start)) s wall time"
  python3 "$root/syn/check.py" "$out" "$nick"
}

case $step in
  synth)
    unit=${unit:-ctdc_top}
    size=${size:-large}
    nick=${unit}_$size
    report=$out/$nick/timing.txt
    mkdir -p "$out/$nick"
    "${flow[@]}" NUM_CORES="$cores" UNIT="$unit" BUILD_SIZE="$size" synth
    rm -f "$report" "$report.paths"
    "${flow[@]}" NUM_CORES="$cores" UNIT="$unit" BUILD_SIZE="$size" run RUN_SCRIPT="$root/syn/sta.tcl" \
      CTDC_STAGE=synth CTDC_REPORT="$report" RUN_LOG_NAME_STEM=ctdc_sta
    cat "$report"

    # CHECKS
    for name in "${figures[@]}"; do
      value=$(awk -v key="$name" '$1 == key { print $2 }' "$report")
      if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        echo "timing report: $name missing or not a number"
        exit 1
      fi
    done
    [ -s "$report.paths" ] || { echo "timing report: path report missing"; exit 1; }
    if awk '$1 == "in2out_paths" && $2 != 0 { bad = 1 } END { exit !bad }' "$report"; then
      echo "timing: combinational path from an input to an output"
      exit 1
    fi
    if awk '$1 == "setup_wns_ps" && $2 < 0 { bad = 1 } END { exit !bad }' "$report"; then
      echo "timing: negative setup slack, worst paths in $report.paths"
      exit 1
    fi
    ;;
  pnr)
    # The whole block is past what routes here, so a release lays out the units one by one.
    size=${size:-small}
    units=${unit:-ctdc_ingress ctdc_hist ctdc_cdf ctdc_drift ctdc_lut ctdc_merge ctdc_seq}
    failed=()
    for name in $units; do
      layout "$name" "$size" || failed+=("$name")
    done
    if [ ${#failed[@]} -ne 0 ]; then
      echo "layout failed: ${failed[*]}"
      exit 1
    fi
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
