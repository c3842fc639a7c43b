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
case $step in
  synth)
    "${flow[@]}" synth
    "${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" CTDC_REPORT="$out/timing.txt" RUN_LOG_NAME_STEM=ctdc_sta
    stat=$(find "$out/reports" -name synth_stat.txt | head -n 1)
    [ -n "$stat" ] || { echo "synthesis statistics missing"; exit 1; }
    cells=$(grep -m1 -E "Chip area|cells" "$stat" || true)
    echo "synthesis: $cells"
    cat "$out/timing.txt"
    grep -q '^worst_setup_slack_ps' "$out/timing.txt" || { echo "timing report incomplete"; exit 1; }
    ;;
  pnr)
    "${flow[@]}"
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
