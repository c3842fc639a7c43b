#!/usr/bin/env bash
set -uo pipefail
out=${1:?usage: scripts/coverage.sh <outdir>}
lists=(dv/tests/regress.list dv/tests/regress_b.list)
unit_runs=("unit_sort large 1" "unit_sort small 1" "unit_hist large 1")
known_file=dv/tests/known_issues.list
timeout_s=${RUN_TIMEOUT:-1500}
errors=0
mkdir -p "$out/log" "$out/dat"

verilate() {
  local dir=$1 top=$2
  shift 2
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O3 -j 4 --coverage-line --coverage-user \
      --Mdir "$dir" -o sim --top-module "$top" "$@" >"$dir/build.log" 2>&1; then
    echo "build $dir: FAIL (see $dir/build.log)"
    errors=1
  fi
}

# RUN LIST
runs=()
for list in "${lists[@]}"; do
  [ -f "$list" ] || { echo "missing run list $list"; exit 1; }
  while read -r line; do
    line=${line%%#*}
    [ -n "${line// /}" ] && runs+=("$line")
  done <"$list"
done
for unit in "${unit_runs[@]}"; do
  set -- $unit
  printf '%s\n' "${runs[@]}" | grep -qE "^$1[[:space:]]+$2([[:space:]]|$)" || runs+=("$unit")
done

# BUILDS
# The builds run one after another so that no more than four compile jobs share the machine.
verilate "$out/tb_large" tb_ctdc -GNumCh=8 -GNumEng=2 -f rtl/ctdc.f -f dv/tb/tb.f
verilate "$out/tb_small" tb_ctdc -GNumCh=2 -GNumEng=1 -f rtl/ctdc.f -f dv/tb/tb.f
for lanes in large:8 small:2; do
  verilate "$out/unit_sort_${lanes%%:*}" tb_ctdc_sort -GNumLanes=${lanes##*:} -Irtl/include \
    rtl/ctdc_pkg.sv rtl/ctdc_sort.sv dv/unit/sort/tb_ctdc_sort.sv
done
verilate "$out/unit_hist" tb_ctdc_hist -f dv/unit/hist/hist.f

# RUNS
run_one() {
  local line=$1 out=$2 timeout_s=$3
  set -- $line
  local test=$1 size=$2 seed=$3
  shift 3
  local name=${test}_${size}_${seed} exe=$out/tb_$size/sim
  case $test in
    unit_sort) exe=$out/unit_sort_$size/sim ;;
    unit_hist) exe=$out/unit_hist/sim ;;
  esac
  local log=$out/log/$name.log dat=$out/dat/$name.dat
  rm -f "$dat"
  if [ ! -x "$exe" ]; then
    echo "$name noexe"
    return
  fi
  timeout "$timeout_s" "$exe" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$dat" "$@" >"$log" 2>&1
  local rc=$? verdict=fail
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qE "%Error|%Fatal|TEST FAILED" "$log"; then
    verdict=pass
  fi
  echo "$name $verdict"
}
export -f run_one
printf '%s\n' "${runs[@]}" | xargs -P 3 -I{} bash -c 'run_one "$@"' _ {} "$out" "$timeout_s" \
  | sort >"$out/results.txt"

# MERGE
# Coverage is credited from passing runs only. A failing run is listed and left out.
passed=()
while read -r name verdict; do
  case $verdict in
    pass)
      if [ -s "$out/dat/$name.dat" ]; then
        passed+=("$out/dat/$name.dat")
      else
        echo "run $name: passed but wrote no coverage data"
        errors=1
      fi ;;
    noexe) echo "run $name: no executable"; errors=1 ;;
    *) echo "run $name: FAIL, not credited (log $out/log/$name.log)" ;;
  esac
done <"$out/results.txt"
[ "$(wc -l <"$out/results.txt")" -eq ${#runs[@]} ] || { echo "runner lost results"; errors=1; }
[ ${#passed[@]} -gt 0 ] || { echo "no passing run to merge"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${passed[@]}" >"$out/merge.log" 2>&1 \
  || { echo "merge failed (see $out/merge.log)"; exit 1; }
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || { echo "annotate failed (see $out/annotate.log)"; errors=1; }
echo "${#passed[@]} of ${#runs[@]} runs credited"

# REPORT
python3 scripts/coverage_report.py "$out/merged.dat" dv/coverage_waivers.txt | tee "$out/report.txt"
rc=${PIPESTATUS[0]}
[ $errors -eq 0 ] || { echo "coverage: FAIL (a build or run could not complete)"; exit 1; }
case $rc in
  0) echo "coverage: pass" ;;
  3)
    if [ -f "$known_file" ] && grep -qE "^coverage([[:space:]]|$)" "$known_file"; then
      echo "coverage: below target, listed as a known issue"
    else
      echo "coverage: FAIL (below target)"
      exit 1
    fi ;;
  *) echo "coverage: FAIL (report could not be produced)"; exit 1 ;;
esac
