#!/usr/bin/env bash
# Runs every SymbiYosys proof in formal/ and every mutant equivalence in formal/eqy/, and fails
# unless each one ends in PASS.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
# A proof that alone takes 110 to 230 s took more than 600 s on two cores beside the simulation
# runs, so the limit guards against a hang with room for a small machine.
limit=${FORMAL_TIMEOUT:-1200}
export TMPDIR=/tmp

passed=0
failed=0
start_all=$SECONDS

report() {
  if [ "$2" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$1: $2 ($(($SECONDS - $3)) s)"
}

# PROOFS
# Each task of a file with tasks is a proof of its own, named <file>_<task>.
cd "$root/formal"
for sby_file in *.sby; do
  name=${sby_file%.sby}
  tasks=$(sby --dumptasks "$sby_file" 2>/dev/null)
  for task in ${tasks:--}; do
    run=$name
    args=()
    if [ "$task" != - ]; then
      run=${name}_$task
      args=("$task")
    fi
    start=$SECONDS
    timeout "$limit" sby -f -d "$out/$run" "$sby_file" "${args[@]}" >"$out/$run.log" 2>&1
    rc=$?
    status=$(awk '{print $1; exit}' "$out/$run/status" 2>/dev/null)
    if [ "$rc" -eq 124 ]; then
      status=TIMEOUT
    fi
    report "$run" "${status:-ERROR}" "$start"
  done
done

# MUTANT EQUIVALENCE
# Each formal/eqy/<id>.eqy compares the unit with the mutant of that row of the mutant table,
# applied to a copy of its file. A row whose old text is on no line, or on several when its
# own line has moved, fails.
for eqy_file in "$root"/formal/eqy/*.eqy; do
  id=$(basename "$eqy_file" .eqy)
  start=$SECONDS
  work="$out/eqy/$id"
  rm -rf "$work"
  mkdir -p "$work/mutant"
  ln -s "$root/rtl" "$work/rtl"
  if ! python3 - "$root/dv/mutants/mutants.tsv" "$id" "$root" "$work/mutant" <<'EOF'; then
import os
import sys

table, wanted, root, target = sys.argv[1:]
for text in open(table):
    fields = text.rstrip("\n").split("\t")
    if text.startswith("#") or fields[0] != wanted:
        continue
    path, line, old, new = fields[2], int(fields[3]), fields[5], fields[6]
    lines = open(os.path.join(root, path)).readlines()
    if line > len(lines) or old not in lines[line - 1]:
        found = [n for n, text in enumerate(lines, 1) if old in text]
        if len(found) != 1:
            sys.exit(f"{wanted}: '{old}' not on {path}:{line}")
        print(f"{wanted}: '{old}' found on {path}:{found[0]}, the table says {line}")
        line = found[0]
    lines[line - 1] = lines[line - 1].replace(old, new, 1)
    open(os.path.join(target, os.path.basename(path)), "w").writelines(lines)
    sys.exit(0)
sys.exit(f"{wanted}: no such row")
EOF
    report "eqy $id" ERROR "$start"
    continue
  fi
  (cd "$work" && timeout "$limit" eqy -f -j 2 -d run "$eqy_file" >"$work/eqy.log" 2>&1)
  rc=$?
  status=$(grep -o 'DONE ([A-Z]*' "$work/eqy.log" | tail -1 | cut -c7-)
  if [ "$rc" -eq 124 ]; then
    status=TIMEOUT
  elif [ "$rc" -ne 0 ] && [ "$status" = PASS ]; then
    status=ERROR
  fi
  report "eqy $id" "${status:-ERROR}" "$start"
done

echo "$passed passed, $failed failed ($((SECONDS - start_all)) s)"
[ "$failed" -eq 0 ]
