#!/usr/bin/env bash
set -euo pipefail
out=$(realpath -m "${1:-build/gate}")
results=$(realpath -m "${2:-build/syn/results/asap7}")
shift 2 || true
units=("$@")
[ ${#units[@]} -gt 0 ] || units=(ctdc_top ctdc_trig_top ctdc_acq_top)
here=$(cd "$(dirname "$0")" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)

# NETLISTS
# Every unit asked for must have its netlist before any run starts.
missing=0
for unit in "${units[@]}"; do
  case $unit in
    ctdc_top | ctdc_trig_top | ctdc_acq_top) ;;
    *)
      echo "gate: unknown unit $unit (ctdc_top, ctdc_trig_top or ctdc_acq_top)"
      exit 1
      ;;
  esac
  netlist=$results/${unit}_small/base/1_2_yosys.v
  if [ ! -s "$netlist" ]; then
    echo "gate: no netlist at $netlist (make synth UNIT=$unit BUILD_SIZE=small makes it)"
    missing=1
  fi
done
[ $missing -eq 0 ] || exit 1

# RUNS
# The netlists need only the RVT logic and flop models, and the TDC and the acquisition
# controller also our own macro models.
failed=()
for unit in "${units[@]}"; do
  netlist=$results/${unit}_small/base/1_2_yosys.v
  dir=$out/$unit
  mkdir -p "$dir"
  rm -f "$dir/gate.log"
  case $unit in
    ctdc_top)
      top=ctdc_gate_tb
      sources=("$here/ctdc_gate_tb.v" "$here/ctdc_gate_macros.v")
      ;;
    ctdc_trig_top)
      top=ctdc_trig_gate_tb
      sources=("$here/ctdc_trig_gate_tb.v")
      ;;
    ctdc_acq_top)
      top=ctdc_acq_gate_tb
      sources=("$here/ctdc_acq_gate_tb.v" "$here/ctdc_gate_macros.v")
      ;;
  esac
  start=$SECONDS
  if iverilog -g2012 -I "$here" -o "$dir/$top.vvp" -s "$top" "${sources[@]}" "$netlist" "${cells[@]}" \
      && vvp -n "$dir/$top.vvp" | tee "$dir/gate.log" && grep -q '^PASSED' "$dir/gate.log"; then
    echo "gate $unit: pass in $((SECONDS - start)) s"
  else
    echo "gate $unit: FAIL in $((SECONDS - start)) s (log $dir/gate.log)"
    failed+=("$unit")
  fi
done
if [ ${#failed[@]} -ne 0 ]; then
  echo "gate failed: ${failed[*]}"
  exit 1
fi
