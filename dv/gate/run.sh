#!/usr/bin/env bash
set -euo pipefail
out=$(realpath -m "${1:-build/gate}")
netlist=$(realpath -m "${2:-build/syn/results/asap7/ctdc_top_small/base/1_2_yosys.v}")
here=$(cd "$(dirname "$0")" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
if [ ! -s "$netlist" ]; then
  echo "gate: no netlist at $netlist (make synth BUILD_SIZE=small makes it)"
  exit 1
fi
mkdir -p "$out"

# The synthesized netlist needs only the RVT logic and flop models, and our own macro models.
iverilog -g2012 -o "$out/ctdc_gate.vvp" -s ctdc_gate_tb "$here/ctdc_gate_tb.v" \
  "$here/fakeram7_2048x39.v" "$here/fakeregfile_64x64.v" "$netlist" "$cells"/asap7sc7p5t_*_RVT_*.v
vvp -n "$out/ctdc_gate.vvp" | tee "$out/gate.log"
grep -q '^PASSED' "$out/gate.log"
