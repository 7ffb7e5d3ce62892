#!/usr/bin/env bash
# Formal proof runner
#
#   tools/formal.sh OUT_DIR PROOF.sby...
#
# Runs every proof file at once with SymbiYosys (each runs its own tasks in
# parallel), one log per file and one work folder per task in OUT_DIR. Prints
# one PASS or FAIL line per task with its mode and depth, then
# 'N passed, N failed'. A task that leaves no status, or ends FAIL, UNKNOWN,
# ERROR or TIMEOUT, fails. Run from the repository root.
set -uo pipefail

out=${1:?output folder}; shift
SBY=${SBY:-sby}
YOSYS=${YOSYS:-yosys}
YOSYS_ABC=${YOSYS_ABC:-yosys-abc}
if (($# == 0)); then
  echo "FAIL formal: no proof in formal/"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out"
start=$(date +%s)

# Start every proof file
pids=()
for proof in "$@"; do
  name=$(basename "$proof" .sby)
  echo "RUN  formal $name"
  "$SBY" -f --yosys "$YOSYS" --abc "$YOSYS_ABC" --prefix "$out/$name" "$proof" \
    > "$out/$name.log" 2>&1 &
  pids+=($!)
done
for pid in "${pids[@]}"; do wait "$pid"; done

# Judge every task of every file
passed=0 failed=0
for proof in "$@"; do
  name=$(basename "$proof" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*#/d;/^[[:space:]]*$/d;p}' "$proof" \
          | awk '{print $1}')
  [[ -z $tasks ]] && tasks=.
  for task in $tasks; do
    if [[ $task == . ]]; then
      work=$out/$name label=$name
    else
      work=$out/${name}_$task label="$name $task"
    fi
    kind=
    if [[ -f $work/config.sby ]]; then
      mode=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="mode"{print $2}' "$work/config.sby")
      depth=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="depth"{print $2}' "$work/config.sby")
      if [[ $mode == prove ]]; then
        kind="prove, unbounded"
      else
        kind="$mode, depth ${depth:-20}"
      fi
    fi
    status=$(awk '{print $1}' "$work/status" 2>/dev/null)
    if [[ $status == PASS ]]; then
      echo "PASS formal $label ($kind)"
      passed=$((passed + 1))
    else
      echo "FAIL formal $label (${status:-no status}${kind:+, $kind}; see $out/$name.log)"
      grep -h "\[$work\] summary:" "$out/$name.log" | tail -n 5
      failed=$((failed + 1))
    fi
  done
done

echo "formal proofs took $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"
((failed == 0))
