#!/usr/bin/env bash
set -uo pipefail
usage="usage: scripts/regress.sh [--coverage|--instrumented] [--build-only] OUT LIST..."
coverage=0
check=0
build_only=0
# A mutant row builds with --instrumented, like --coverage but without the merge and the check,
# so that it reuses the compiled objects of the coverage run.
while [[ ${1:-} == --* ]]; do
  case $1 in
    --coverage) coverage=1 check=1 ;;
    --instrumented) coverage=1 ;;
    --build-only) build_only=1 ;;
    *) echo "unknown option $1"; echo "$usage"; exit 1 ;;
  esac
  shift
done
[ $# -ge 2 ] || { echo "$usage"; exit 1; }
out=$1
shift
lists=("$@")
jobs=${JOBS:-$(nproc)}
known_file=dv/tests/known_issues.list
waiver_file=dv/coverage_waivers.txt
timeout_s=${RUN_TIMEOUT:-1500}
mkdir -p "$out"
out_abs=$(cd "$out" && pwd)

# BUILD OPTIONS
# Each initial block of a testbench, with the tests it calls inlined, becomes one coroutine of up
# to 200,000 lines that GCC needs minutes to optimize, while a run spends little time in it. Files
# that hold such code and none of the logic are compiled at -O0, like Verilator's slow files. Where
# the testbench is inlined into the root class, its first file also holds the scheduler's loop
# functions, which are short, so that file is compiled at -O0 as well. Small output files and the
# compiler cache let a one-line RTL change recompile only the files of the changed logic.
cat >"$out/sequences.mk" <<'MK'
FAST_CPP := $(addsuffix .cpp,$(VM_CLASSES_FAST))
LOOP := ___eval_(initial|sample|ico|act|inact|nba|obs|react|postponed)\(
INITIAL := $(shell grep -lE '^VlCoroutine .*___eval_initial__.*\{$$' $(FAST_CPP))
EVALUATE := $(shell grep -HE '^(VL_INLINE_OPT )?(void|bool) .*___(eval|act|nba|ico)_.*\{$$' $(FAST_CPP) | grep -vE '$(LOOP)' | cut -d: -f1)
SEQUENCES := $(patsubst %.cpp,%.o,$(filter-out $(EVALUATE),$(INITIAL)))
$(SEQUENCES): private OPT_FAST := $(OPT_SLOW)
$(SEQUENCES): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(SEQUENCES): $(VK_PCH_H).slow.gch
MK
# Every assertion asks the runtime library whether assertions are on, and at Verilator's -Os that
# query took a third of a run.
make_flags="-f $out_abs/sequences.mk OPT_GLOBAL=-O3"
if command -v ccache >/dev/null; then
  make_flags+=" OBJCACHE=ccache"
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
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
  rm -f "$dir/build.ok"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O3 -j "$jobs" --output-split 2000 --output-groups 0 \
      "${cov_flags[@]}" -MAKEFLAGS "$make_flags" \
      --Mdir "$dir" -o sim --top-module "$top" "$@" >"$dir/build.log" 2>&1; then
    echo "build $dir: FAIL (see $dir/build.log)"
    return 1
  fi
  touch "$dir/build.ok"
}

# TESTBENCHES
# Sets tb_dir to the build folder of a test on a build size and tb_args to the top and the
# Verilator arguments.
testbench() {
  local test=$1 size=$2 unit
  case $test in
    unit_sort)
      tb_dir=unit_sort_$size
      tb_args=(tb_ctdc_sort -GNumLanes=8 -Irtl/include rtl/ctdc_pkg.sv rtl/ctdc_lane_stage.sv
        rtl/ctdc_sort.sv dv/unit/sort/tb_ctdc_sort.sv)
      [ "$size" = small ] && tb_args[1]=-GNumLanes=2 ;;
    unit_hist)
      tb_dir=unit_hist
      tb_args=(tb_ctdc_hist -f dv/unit/hist/hist.f) ;;
    unit_trig_*)
      unit=${test#unit_}
      tb_dir=$test
      tb_args=(tb_ctdc_$unit -f dv/unit/$unit/$unit.f) ;;
    unit_acq_*)
      # A unit testbench with the build parameters takes the small build's values on small lines.
      unit=${test#unit_}
      tb_dir=${test}_$size
      tb_args=(tb_ctdc_$unit -f dv/unit/$unit/$unit.f)
      if [ "$size" = small ]; then
        for param in NumCh NumTdc; do
          grep -Eq "parameter int unsigned $param\b" dv/unit/$unit/tb_ctdc_$unit.sv && tb_args+=(-G$param=2)
        done
      fi ;;
    unit_dec_*)
      unit=${test#unit_}
      tb_dir=${test}_$size
      tb_args=(tb_ctdc_$unit -f dv/unit/$unit/$unit.f)
      if [ "$size" = small ]; then
        for param in NumCh NumTdc; do
          grep -Eq "parameter int unsigned $param\b" dv/unit/$unit/tb_ctdc_$unit.sv && tb_args+=(-G$param=2)
        done
      fi ;;
    dec_*)
      tb_dir=dec_$size
      tb_args=(tb_ctdc_dec -GNumCh=4 -GNumTdc=8 -f dv/tb/dec.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 tb_args[2]=-GNumTdc=2 ;;
    sys_dec_*)
      # Crescent-TDC, the decimator and the acquisition controller on one clock.
      tb_dir=sys_dec_$size
      tb_args=(tb_ctdc_sys_dec -GNumCh=8 -GNumEng=2 -GAcqCh=4 -f dv/tb/sys_dec.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 tb_args[2]=-GNumEng=1 tb_args[3]=-GAcqCh=2
      [ $coverage -eq 1 ] && tb_args+=(dv/tb/ctdc_sys_dec_cov.sv) ;;
    trig_*)
      tb_dir=trig_$size
      tb_args=(tb_ctdc_trig -GNumCh=4 -f rtl/ctdc_trig.f -f dv/tb/trig.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 ;;
    acq_*)
      tb_dir=acq_$size
      tb_args=(tb_ctdc_acq -GNumCh=4 -GNumTdc=8 -f dv/tb/acq.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 tb_args[2]=-GNumTdc=2 ;;
    sys_*)
      # Crescent-TDC and the acquisition controller on one clock. With coverage the counts of the
      # random initial state are zeroed at the end of the first reset, as in the other tops.
      tb_dir=sys_$size
      tb_args=(tb_ctdc_sys -GNumCh=8 -GNumEng=2 -GAcqCh=4 -f dv/tb/sys.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 tb_args[2]=-GNumEng=1 tb_args[3]=-GAcqCh=2
      [ $coverage -eq 1 ] && tb_args+=(dv/tb/ctdc_sys_cov.sv) ;;
    *)
      tb_dir=tb_$size
      tb_args=(tb_ctdc -GNumCh=8 -GNumEng=2 -f rtl/ctdc.f -f dv/tb/tb.f)
      [ "$size" = small ] && tb_args[1]=-GNumCh=2 tb_args[2]=-GNumEng=1 ;;
  esac
  tb_dir=$out/$tb_dir$suffix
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
declare -A builds
for line in "${runs[@]}"; do
  set -- $line
  testbench "$1" "$2"
  [ -n "${builds[$tb_dir]:-}" ] && continue
  builds[$tb_dir]=1
  # No more builds at once than cores, each with its own parallel make, to bound the memory.
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  verilate "$tb_dir" "${tb_args[@]}" &
done
# Each build leaves a mark when it succeeds. Waiting on the build's pid is not enough, because
# the shell forgets a finished job's status once its pid is reused, which happens on a loaded
# machine while the longest builds run.
wait
build_fail=0
for dir in "${!builds[@]}"; do [ -f "$dir/build.ok" ] || build_fail=1; done
if [ $build_only -eq 1 ]; then
  [ $build_fail -eq 0 ]
  exit
fi

# RUNS
run_one() {
  local out=$2 timeout_s=$3 coverage=$4
  set -- $1
  local dir=$1 test=$2 size=$3 seed=$4
  shift 4
  local log name=${test}_${size}_${seed}
  log="$out/log/$name.log"
  local dat="$out/dat/$name.dat" cov_arg=()
  rm -f "$dat"
  [ "$coverage" -eq 1 ] && cov_arg=(+verilator+coverage+file+"$dat")
  local start=$SECONDS
  if [ ! -x "$dir/sim" ]; then
    echo "no executable" >"$log"
    echo "$test $size $seed FAIL 0"
    return
  fi
  timeout "$timeout_s" "$dir/sim" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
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
for line in "${runs[@]}"; do
  set -- $line
  testbench "$1" "$2"
  echo "$tb_dir" $line
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" "$timeout_s" "$coverage" \
  >"$out/results.txt"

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
[ $check -eq 1 ] || { [ $failed -eq 0 ]; exit; }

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
