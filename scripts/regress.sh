#!/usr/bin/env bash
# Builds the testbenches and runs every line of the given run lists.
# Usage: scripts/regress.sh [--coverage] OUT LIST...
# A run list line is: <test> <large|small> <seed> [plusargs...]
# Tests named unit_<name> run that unit's own testbench, and trig_<name> the trigger engine's.
# With --coverage the testbenches are built with line and user cover points, the data of the
# passing runs is merged and the run fails unless the coverage targets are met.
set -uo pipefail
coverage=0
if [ "${1:-}" = --coverage ]; then
  coverage=1
  shift
fi
out=${1:?usage: scripts/regress.sh [--coverage] OUT LIST...}
shift
lists=("$@")
jobs=${JOBS:-$(nproc)}
known_file=dv/tests/known_issues.list
waiver_file=dv/coverage_waivers.txt
timeout_s=${RUN_TIMEOUT:-1500}
mkdir -p "$out"

# CXX_OPT replaces the C++ optimization level of the generated model (Verilator uses -Os).
make_flags=()
if [ -n "${CXX_OPT:-}" ]; then
  make_flags=(-MAKEFLAGS "OPT_FAST=$CXX_OPT OPT_GLOBAL=$CXX_OPT")
fi

cov_flags=()
suffix=""
if [ $coverage -eq 1 ]; then
  # Counts taken before the first reset ends come from the random initial state, so the
  # bound checker zeroes them when that reset ends.
  cov_flags=(--coverage-line --coverage-user dv/tb/ctdc_cov_clear.sv)
  suffix=_cov
fi

verilate() {
  local dir=$1 top=$2
  shift 2
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O3 -j "$jobs" "${cov_flags[@]}" "${make_flags[@]}" \
      --Mdir "$dir" -o sim --top-module "$top" "$@" >"$dir/build.log" 2>&1; then
    echo "build $dir: FAIL (see $dir/build.log)"
    return 1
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
[ ${#runs[@]} -gt 0 ] || { echo "no runs listed"; exit 1; }

# Start the longest runs first, so the last runs do not leave cores idle. The cycle limit
# stands in for the run time.
mapfile -t runs < <(for line in "${runs[@]}"; do
  limit=0
  [[ $line =~ \+MAXCYC=([0-9]+) ]] && limit=${BASH_REMATCH[1]}
  printf '%s\t%s\n' "$limit" "$line"
done | sort -s -t $'\t' -k1,1nr | cut -f2-)

# BUILDS
declare -A need
for line in "${runs[@]}"; do
  set -- $line
  need["$1:$2"]=1
done
build_fail=0
pids=()
for key in "${!need[@]}"; do
  test=${key%%:*}
  size=${key##*:}
  params="-GNumCh=8 -GNumEng=2"
  [ "$size" = small ] && params="-GNumCh=2 -GNumEng=1"
  case $test in
    unit_sort)
      [ "$size" = small ] && params="-GNumLanes=2" || params="-GNumLanes=8"
      dir="$out/unit_sort_$size$suffix"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_sort $params -Irtl/include rtl/ctdc_pkg.sv rtl/ctdc_lane_stage.sv \
        rtl/ctdc_sort.sv dv/unit/sort/tb_ctdc_sort.sv & pids+=($!) ;;
    unit_hist)
      dir="$out/unit_hist$suffix"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_hist -f dv/unit/hist/hist.f & pids+=($!) ;;
    unit_trig_*)
      unit=${test#unit_}
      dir="$out/${test}$suffix"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_$unit -f dv/unit/$unit/$unit.f & pids+=($!) ;;
    trig_*)
      params="-GNumCh=4"
      [ "$size" = small ] && params="-GNumCh=2"
      dir="$out/trig_$size$suffix"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_trig $params -f rtl/ctdc_trig.f -f dv/tb/trig.f & pids+=($!) ;;
    *)
      dir="$out/tb_$size$suffix"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc $params -f rtl/ctdc.f -f dv/tb/tb.f & pids+=($!) ;;
  esac
done
for pid in "${pids[@]}"; do wait "$pid" || build_fail=1; done
rm -rf "$out"/*.started

# RUNS
run_one() {
  local line=$1 out=$2 timeout_s=$3 suffix=$4 coverage=$5
  set -- $line
  local test=$1 size=$2 seed=$3
  shift 3
  local exe log name=${test}_${size}_${seed}
  case $test in
    unit_sort) exe="$out/unit_sort_$size$suffix/sim" ;;
    unit_hist) exe="$out/unit_hist$suffix/sim" ;;
    unit_trig_*) exe="$out/$test$suffix/sim" ;;
    trig_*) exe="$out/trig_$size$suffix/sim" ;;
    *) exe="$out/tb_$size$suffix/sim" ;;
  esac
  log="$out/log/$name.log"
  local dat="$out/dat/$name.dat" cov_arg=()
  rm -f "$dat"
  [ "$coverage" -eq 1 ] && cov_arg=(+verilator+coverage+file+"$dat")
  local start=$SECONDS
  if [ ! -x "$exe" ]; then
    echo "no executable" >"$log"
    echo "$test $size $seed FAIL 0"
    return
  fi
  timeout "$timeout_s" "$exe" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${cov_arg[@]}" "$@" >"$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qE "%Error|%Fatal|TEST FAILED" "$log"; then
    verdict=pass
  fi
  [ $rc -eq 124 ] && echo "wall-clock timeout after ${timeout_s}s" >>"$log"
  echo "$test $size $seed $verdict $((SECONDS - start))"
}
export -f run_one
mkdir -p "$out/log" "$out/dat"
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" \
  "$timeout_s" "$suffix" "$coverage" >"$out/results.txt"

# SUMMARY
passed=0
failed=0
known=0
credited=()
while read -r test size seed verdict secs; do
  is_known=0
  [ -f "$known_file" ] && grep -qE "^$test[[:space:]]+$size([[:space:]]|$)" "$known_file" && is_known=1
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    credited+=("$out/dat/${test}_${size}_${seed}.dat")
    note=""
    [ $is_known -eq 1 ] && note=" (listed as a known issue, now passing)"
    printf '%-28s %-6s seed %-6s pass  %5ss%s\n' "$test" "$size" "$seed" "$secs" "$note"
  elif [ $is_known -eq 1 ]; then
    known=$((known + 1))
    printf '%-28s %-6s seed %-6s KNOWN %5ss (known issue, see README)\n' "$test" "$size" "$seed" "$secs"
  else
    failed=$((failed + 1))
    printf '%-28s %-6s seed %-6s FAIL  %5ss log %s\n' "$test" "$size" "$seed" "$secs" \
      "$out/log/${test}_${size}_${seed}.log"
  fi
done < <(sort "$out/results.txt")
[ "$(wc -l <"$out/results.txt")" -eq ${#runs[@]} ] || { echo "runner lost results"; failed=$((failed + 1)); }
[ $build_fail -eq 0 ] || failed=$((failed + 1))
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ $coverage -eq 1 ] || { [ $failed -eq 0 ]; exit; }

# COVERAGE
# Only passing runs are credited. A failing run, known or not, adds nothing.
cov_fail=0
for dat in "${credited[@]}"; do
  [ -s "$dat" ] || { echo "coverage: $dat missing after a passing run"; cov_fail=1; }
done
if [ ${#credited[@]} -eq 0 ]; then
  echo "coverage: FAIL (no passing run to merge)"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${credited[@]}" >"$out/merge.log" 2>&1; then
  echo "coverage: FAIL (merge, see $out/merge.log)"
  exit 1
fi
if ! verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
    >"$out/annotate.log" 2>&1; then
  echo "coverage: FAIL (annotate, see $out/annotate.log)"
  cov_fail=1
fi
echo "coverage of ${#credited[@]} of ${#runs[@]} runs"
python3 scripts/coverage_report.py "$out/merged.dat" "$waiver_file" >"$out/coverage.txt" 2>&1
report_rc=$?
cat "$out/coverage.txt"
for section in "line coverage" "branch coverage" "cover points"; do
  grep -q "^$section " "$out/coverage.txt" || { echo "coverage: no $section line in the report"; cov_fail=1; }
done
case $report_rc in
  0) ;;
  3) echo "coverage: below target"; cov_fail=1 ;;
  *) echo "coverage: report could not be produced"; cov_fail=1 ;;
esac
if [ $cov_fail -eq 0 ]; then
  echo "coverage: pass"
else
  echo "coverage: FAIL"
fi
[ $failed -eq 0 ] && [ $cov_fail -eq 0 ]
