#!/usr/bin/env bash
# Runs every SymbiYosys proof in formal/ and fails unless each one ends in PASS.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
limit=${FORMAL_TIMEOUT:-300}
export TMPDIR=/tmp

passed=0
failed=0
start_all=$SECONDS
cd "$root/formal"
for sby_file in *.sby; do
  name=${sby_file%.sby}
  start=$SECONDS
  timeout "$limit" sby -f -d "$out/$name" "$sby_file" >"$out/$name.log" 2>&1
  rc=$?
  status=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)
  if [ "$rc" -eq 124 ]; then
    status=TIMEOUT
  fi
  status=${status:-ERROR}
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$name: $status ($((SECONDS - start)) s)"
done
echo "$passed passed, $failed failed ($((SECONDS - start_all)) s)"
[ "$failed" -eq 0 ]
