#!/usr/bin/env bash
# Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net.
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
status=0
for build in "8 2" "2 1"; do
  set -- $build
  name="ch$1"
  log="$out/$name.log"
  if ! yosys -l "$log" -q -p "
      read_slang -f rtl/ctdc.f --top ctdc_top -G NumCh=$1 -G NumEng=$2 -D SYNTHESIS;
      hierarchy -check -top ctdc_top;
      proc;
      flatten;
      opt_clean;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
      check -assert -noinit;
      stat" >/dev/null; then
    echo "elab $name: FAIL (see $log)"
    status=1
  else
    echo "elab $name: pass"
  fi
done
exit $status
