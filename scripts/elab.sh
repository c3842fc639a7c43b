#!/usr/bin/env bash
# Yosys elaboration of every build: no latch, no combinational loop, no undriven or multiply driven net.
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
status=0
# name, file list, top, parameters
builds=(
  "ch8 rtl/ctdc.f ctdc_top -G NumCh=8 -G NumEng=2"
  "ch2 rtl/ctdc.f ctdc_top -G NumCh=2 -G NumEng=1"
  "trig4 rtl/ctdc_trig.f ctdc_trig_top -G NumCh=4"
  "trig2 rtl/ctdc_trig.f ctdc_trig_top -G NumCh=2"
  "acq4 rtl/ctdc_acq.f ctdc_acq_top -G NumCh=4 -G NumTdc=8"
  "acq2 rtl/ctdc_acq.f ctdc_acq_top -G NumCh=2 -G NumTdc=2"
  "dec4 rtl/ctdc_dec.f ctdc_dec_top -G NumCh=4 -G NumTdc=8"
  "dec2 rtl/ctdc_dec.f ctdc_dec_top -G NumCh=2 -G NumTdc=2"
)
for build in "${builds[@]}"; do
  set -- $build
  name=$1
  list=$2
  top=$3
  shift 3
  log="$out/$name.log"
  if ! yosys -l "$log" -q -p "
      read_slang -f $list --top $top $* -D SYNTHESIS;
      hierarchy -check -top $top;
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
