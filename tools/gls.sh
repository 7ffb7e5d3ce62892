#!/usr/bin/env bash
# Gate-level simulation of a netlist with one cocotb test module
#
#   tools/gls.sh NAME TOP NETLIST TEST_MODULE
#
# Runs TEST_MODULE on NETLIST in Poppy with the ASAP7 cell models, the
# project's macro models and no specify blocks, so every cell is a zero-delay
# four-state model and every flop starts at x. Work folder: build/gls/NAME.
# Passes only when every test case of results.xml passed and the simulator
# reported no error. GLS_THREADS (2) caps the simulator's threads.
set -uo pipefail

name=${1:?run name}
top=${2:?top module}
netlist=${3:?netlist}
module=${4:?test module}
threads=${GLS_THREADS:-2}
PYTHON=${PYTHON:-python3}
export PYTHON

fail() { echo "FAIL gls $name: $*"; exit 1; }

# Check the inputs
[[ -s $netlist ]] || fail "no netlist $netlist (run make synth SYNTH_TOP=$top)"
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7/verilog/stdcell ]] \
  || fail "no ASAP7 cell models under FLOW_HOME"
celldir=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$celldir"/*RVT*.v "$celldir/empty.v")
for f in "${models[@]}"; do [[ -f $f ]] || fail "missing cell model $f"; done
macros=(rtl/macros/*.sv)
[[ -f ${macros[0]} ]] || fail "no macro models in rtl/macros"

# Write the file list
work=build/gls/$name
rm -rf "$work"; mkdir -p "$work"
printf '%s\n' "${models[@]}" "${macros[@]}" "$netlist" >"$work/gls.f"
echo "gls $name: $top from $netlist with $((${#models[@]} + ${#macros[@]})) model files, log in $work/sim.log"

# Run the test
start=$(date +%s)
bash tools/sim_cocotb.sh -b "$work" -t "$top" -m "$module" -f "$work/gls.f" -s 1 \
  -- -nospecify --threads "$threads" >"$work/run.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
grep -E 'INFO +cocotb\.'"$top"' |ERROR|FAIL|PASS ' "$work/sim.log" | grep -v 'VPI: Cannot' | tail -n 40
((rc == 0)) || fail "simulator run exited $rc after $seconds s (see $work/run.log)"

# Judge the report
# Poppy exits 0 when a cocotb test fails, so the report and the log decide.
"$PYTHON" - "$work/results.xml" <<'EOF' || fail "see $work/sim.log ($seconds s)"
import sys
import xml.etree.ElementTree as ET

cases = list(ET.parse(sys.argv[1]).iter("testcase"))
bad = [c.get("name") for c in cases
       if c.find("failure") is not None or c.find("error") is not None
       or c.find("skipped") is not None]
print(f"{len(cases)} test cases, {len(bad)} not passed {bad}")
sys.exit(1 if bad or not cases else 0)
EOF
if grep -q '^ERROR: \|\[ProcAssertFail\]' "$work/sim.log"; then
  fail "simulator error: $(grep -m1 '^ERROR: \|\[ProcAssertFail\]' "$work/sim.log")"
fi
echo "PASS gls $name: $module on $netlist in $seconds s"
