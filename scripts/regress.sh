#!/usr/bin/env bash
# Builds the testbenches and runs every line of the given run lists.
# A run list line is: <test> <large|small> <seed> [plusargs...]
# Tests named unit_<name> run that unit's own testbench.
set -uo pipefail
out=$1
shift
lists=("$@")
jobs=${JOBS:-$(nproc)}
known_file=dv/tests/known_issues.list
timeout_s=${RUN_TIMEOUT:-1500}
mkdir -p "$out"

verilate() {
  local dir=$1 top=$2
  shift 2
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O3 -j "$jobs" \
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
      dir="$out/unit_sort_$size"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_sort $params -Irtl/include rtl/ctdc_pkg.sv rtl/ctdc_sort.sv \
        dv/unit/sort/tb_ctdc_sort.sv & pids+=($!) ;;
    unit_hist)
      dir="$out/unit_hist"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc_hist -f dv/unit/hist/hist.f & pids+=($!) ;;
    *)
      dir="$out/tb_$size"
      [ -d "$dir.started" ] && continue
      mkdir -p "$dir.started"
      verilate "$dir" tb_ctdc $params -f rtl/ctdc.f -f dv/tb/tb.f & pids+=($!) ;;
  esac
done
for pid in "${pids[@]}"; do wait "$pid" || build_fail=1; done
rm -rf "$out"/*.started

# RUNS
run_one() {
  local line=$1 out=$2 timeout_s=$3
  set -- $line
  local test=$1 size=$2 seed=$3
  shift 3
  local exe log
  case $test in
    unit_sort) exe="$out/unit_sort_$size/sim" ;;
    unit_hist) exe="$out/unit_hist/sim" ;;
    *) exe="$out/tb_$size/sim" ;;
  esac
  log="$out/log/${test}_${size}_${seed}.log"
  local start=$SECONDS
  if [ ! -x "$exe" ]; then
    echo "no executable" >"$log"
    echo "$test $size $seed FAIL 0"
    return
  fi
  timeout "$timeout_s" "$exe" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "$@" >"$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qE "%Error|%Fatal|TEST FAILED" "$log"; then
    verdict=pass
  fi
  [ $rc -eq 124 ] && echo "wall-clock timeout after ${timeout_s}s" >>"$log"
  echo "$test $size $seed $verdict $((SECONDS - start))"
}
export -f run_one
mkdir -p "$out/log"
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" "$timeout_s" \
  >"$out/results.txt"

# SUMMARY
passed=0
failed=0
known=0
while read -r test size seed verdict secs; do
  is_known=0
  [ -f "$known_file" ] && grep -qE "^$test[[:space:]]+$size([[:space:]]|$)" "$known_file" && is_known=1
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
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
[ $build_fail -eq 0 ] || failed=$((failed + 1))
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
