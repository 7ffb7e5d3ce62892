#!/usr/bin/env bash
# Formal proof runner
#
#   tools/formal.sh OUT_DIR PROOF...
#
# A PROOF is a SymbiYosys file (formal/*.sby, every task of it) or a planted-fault
# proof (formal/mutants/<id>.sby or .eqy), which formal/mutants/apply.py prepares
# first and which runs in OUT_DIR/mutants/<id>/work. Up to FORMAL_JOBS files run
# at once in the order given, each under a limit of FORMAL_TIMEOUT seconds. Prints
# one PASS or FAIL line per task as it ends, then 'N passed, N failed'. A task
# that leaves no status, or ends FAIL, UNKNOWN, ERROR or TIMEOUT, fails, and so
# does a proof that runs out of time. Run from the repository root.
set -uo pipefail

out=${1:?output folder}; shift
SBY=${SBY:-sby}
EQY=${EQY:-eqy}
YOSYS=${YOSYS:-yosys}
YOSYS_ABC=${YOSYS_ABC:-yosys-abc}
PYTHON=${PYTHON:-python3}
FORMAL_JOBS=${FORMAL_JOBS:-$(nproc)}
FORMAL_TIMEOUT=${FORMAL_TIMEOUT:-3600}
if (($# == 0)); then
  echo "FAIL formal: no proof given"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out/mutants"
start=$(date +%s)
results=$out/results.txt
: > "$results"

# Tasks of a SymbiYosys file, or '.' for a file without tasks
tasks_of() {
  local tasks
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*#/d;/^[[:space:]]*$/d;p}' "$1" \
          | awk '{print $1}')
  echo "${tasks:-.}"
}

# Mode and depth of one task, from its work folder
kind_of() {
  local config=$1/config.sby mode depth
  [[ -f $config ]] || return 0
  mode=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="mode"{print $2}' "$config")
  depth=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="depth"{print $2}' "$config")
  if [[ $mode == prove ]] && grep -q '^smtbmc' <(sed -n '/^\[engines\]/,/^\[/p' "$config"); then
    echo "prove, k-induction depth ${depth:-20}"
  elif [[ $mode == prove ]]; then
    echo "prove, unbounded"
  else
    echo "$mode, depth ${depth:-20}"
  fi
}

# What a k-induction task that did not close reached: the base case and the step
reached_of() {
  local log=$1 work=$2 base step
  grep -q "\[$work\] engine_0.induction" "$log" || return 0
  base=$(grep -h "\[$work\] engine_0.basecase: .*Checking assertions in step" "$log" | tail -n 1 \
         | sed 's/.*step \([0-9]*\).*/\1/')
  if grep -q "\[$work\] summary: .* returned pass for basecase" "$log"; then
    echo "  REACHED $work: base case passed to step ${base:-?}"
  else
    echo "  REACHED $work: base case not done, last step checked ${base:-none}"
  fi
  step=$(grep -h "\[$work\] engine_0.induction: .*Trying induction in step" "$log" | tail -n 1 \
         | sed 's/.*step \([0-9]*\).*/\1/')
  if grep -q "\[$work\] summary: .* returned FAIL for induction" "$log"; then
    echo "  REACHED $work: induction step failed, counterexample to induction in $work/engine_0"
    grep -h "\[$work\] summary: *failed assertion" "$log" | sed 's/.*failed assertion/  UNPROVED/'
  else
    echo "  REACHED $work: induction step not decided, last step tried ${step:-none}"
  fi
}

# Wall time of one task, from its summary in the log
seconds_of() {
  grep -h "\[$2\] summary: Elapsed clock time" "$1" | tail -n 1 | sed 's/.*(\([0-9]*\)).*/\1/'
}

# Prepare and run one planted-fault proof
run_mutant() {
  local proof=$1 name ext log work label kind rc begin
  name=$(basename "${proof%.*}")
  ext=${proof##*.}
  log=$out/mutants/$name.log work=$out/mutants/$name/work label="mutant $name"
  begin=$(date +%s)
  rm -rf "$work"
  if ! "$PYTHON" formal/mutants/apply.py "$proof" > "$log" 2>&1; then
    echo "FAIL formal $label (fault not applied; see $log)" | tee -a "$results"
    grep -h 'FAIL apply' "$log"
    return
  fi
  if [[ $ext == eqy ]]; then
    timeout "$FORMAL_TIMEOUT" "$EQY" -f -j "${EQY_JOBS:-4}" -d "$work" "$proof" >> "$log" 2>&1
  else
    timeout "$FORMAL_TIMEOUT" "$SBY" -f --yosys "$YOSYS" --abc "$YOSYS_ABC" -d "$work" \
      "$proof" >> "$log" 2>&1
  fi
  rc=$?
  if ((rc == 124)); then
    echo "FAIL formal $label (timed out after $FORMAL_TIMEOUT s; see $log)" | tee -a "$results"
  elif ((rc == 0)) && grep -q 'DONE (PASS' "$log" \
       && ! grep -q 'DONE (\(FAIL\|UNKNOWN\|ERROR\|TIMEOUT\)' "$log"; then
    kind=combinational
    [[ $ext == sby ]] && kind=$(kind_of "$work")
    echo "PASS formal $label ($kind, $(($(date +%s) - begin)) s)" \
      | tee -a "$results"
  else
    echo "FAIL formal $label (rc $rc; see $log)" | tee -a "$results"
    grep -h 'summary:\|DONE' "$log" | tail -n 5
  fi
}

# Run one proof file of the small build and judge each of its tasks
run_proof() {
  local proof=$1 name log work label status kind rc task
  name=$(basename "$proof" .sby)
  log=$out/$name.log
  timeout "$FORMAL_TIMEOUT" "$SBY" -f --yosys "$YOSYS" --abc "$YOSYS_ABC" --prefix "$out/$name" \
    "$proof" > "$log" 2>&1
  rc=$?
  for task in $(tasks_of "$proof"); do
    if [[ $task == . ]]; then
      work=$out/$name label=$name
    else
      work=$out/${name}_$task label="$name $task"
    fi
    kind=$(kind_of "$work")
    status=$(awk '{print $1}' "$work/status" 2>/dev/null)
    if ((rc == 124)); then
      echo "FAIL formal $label (timed out after $FORMAL_TIMEOUT s; see $log)" | tee -a "$results"
      reached_of "$log" "$work"
    elif [[ $status == PASS ]]; then
      [[ $kind == *k-induction* ]] && kind="unbounded, $kind"
      echo "PASS formal $label ($kind, $(seconds_of "$log" "$work") s)" | tee -a "$results"
    else
      echo "FAIL formal $label (${status:-no status}${kind:+, $kind}; see $log)" | tee -a "$results"
      grep -h "\[$work\] summary:" "$log" | tail -n 5
      reached_of "$log" "$work"
    fi
  done
}

# Start the files in the order given, at most FORMAL_JOBS at once
for proof in "$@"; do
  while (($(jobs -rp | wc -l) >= FORMAL_JOBS)); do wait -n; done
  echo "RUN  formal $proof"
  if [[ $proof == */mutants/* ]]; then
    run_mutant "$proof" &
  else
    run_proof "$proof" &
  fi
done
wait

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
echo "formal proofs took $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
