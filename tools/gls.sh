#!/usr/bin/env bash
# Gate-level simulation of a netlist with one cocotb test module
#
#   tools/gls.sh NAME TOP NETLIST TEST_MODULE
#
# Runs TEST_MODULE on NETLIST in Poppy with the ASAP7 cell models, the
# project's macro models and no specify blocks, so every cell is a zero-delay
# four-state model and every flop and clock-gate latch starts at x. Work
# folder: GLS_BUILD/NAME (build/gls). Every clock gate of the netlist is
# watched from the fifth clock edge after TOP's rst_n rises: a latch or gated
# clock at x on an edge of TOP's clk is a simulator error. Passes only when
# every test case of results.xml passed, the simulator reported no error and
# every gate instance was watched. GLS_THREADS (2) caps the simulator's threads.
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
# Take the project's macro models, but not those of kit cells
# The clock gate's own model stands in for the kit's in RTL runs only.
macros=()
for model in rtl/macros/*.sv; do
  cell=$(basename "$model" .sv)
  grep -qE "^module $cell[ (]" "${models[@]}" && continue
  macros+=("$model")
done
((${#macros[@]})) || fail "no macro models in rtl/macros"

# Write the file list
work=${GLS_BUILD:-build/gls}/$name
rm -rf "$work"; mkdir -p "$work"

# Watch every clock gate of the netlist
# The kit's gate model keeps its latch in int_fwire_IQ. The watcher is bound
# to each gate cell that the netlist uses and reads TOP's clock and reset by
# their full names. Each watcher counts itself when bound and again at its
# first check, and a summary eight edges after reset must show both counts
# equal, so a watcher that never armed cannot pass unseen.
gate_cells=($(grep -oE '^ *ICG[A-Za-z0-9]*_ASAP7_75t_R ' "$netlist" | sort -u))
gate_lines=$(grep -cE '^ *ICG[A-Za-z0-9]*_ASAP7_75t_R ' "$netlist")
((gate_lines > 0)) || fail "no ICG* cell in $netlist, so no clock gate can be watched"
for cell in "${gate_cells[@]}"; do
  awk -v cell="$cell" '$1 == "module" && index($2, cell) == 1 { found = 1 } END { exit !found }' "${models[@]}" \
    || fail "no kit model of the gate cell $cell"
done
{
  echo '`timescale 1ns/1ps'
  echo 'package tk_gls_gate_watch_pkg;'
  echo '  int bound = 0;'
  echo '  int armed = 0;'
  echo 'endpackage'
  echo 'module tk_gls_gate_watch (input logic state, input logic GCLK);'
  echo '  int edges = 0;'
  echo '  bit counted = 0;'
  echo '  initial tk_gls_gate_watch_pkg::bound++;'
  echo "  always @(posedge $top.clk) begin"
  echo "    if (!$top.rst_n) edges <= 0;"
  echo '    else if (edges < 4) edges <= edges + 1;'
  echo '    else begin'
  echo '      if (!counted) begin'
  echo '        counted = 1;'
  echo '        tk_gls_gate_watch_pkg::armed++;'
  echo '      end'
  echo '      if ($isunknown(state) || $isunknown(GCLK))'
  echo '        $error("clock gate %m holds %b, gated clock %b", state, GCLK);'
  echo '    end'
  echo '  end'
  echo 'endmodule'
  echo 'module tk_gls_gate_summary;'
  echo '  int edges = 0;'
  echo "  always @(posedge $top.clk) begin"
  echo "    if (!$top.rst_n) edges <= 0;"
  echo '    else if (edges < 8) edges <= edges + 1;'
  echo '    if (edges == 7)'
  echo '      $display("gate watch: %0d of %0d gates checked", tk_gls_gate_watch_pkg::armed,'
  echo '               tk_gls_gate_watch_pkg::bound);'
  echo '  end'
  echo 'endmodule'
  for cell in "${gate_cells[@]}"; do
    echo "bind $cell tk_gls_gate_watch u_gate_watch (.state(int_fwire_IQ), .GCLK(GCLK));"
  done
  echo "bind $top tk_gls_gate_summary u_gate_summary ();"
} >"$work/gate_watch.sv"
printf '%s\n' "${models[@]}" "${macros[@]}" "$netlist" "$work/gate_watch.sv" >"$work/gls.f"
echo "gls $name: $top from $netlist with $((${#models[@]} + ${#macros[@]})) model files," \
  "$gate_lines gate instances of ${#gate_cells[@]} cell types watched, log in $work/sim.log"
echo "gls $name: gate cell model from $(grep -lE '^module ICG' "${models[@]}" | head -1)"

# Keep the gates working
# TK_GATES=open would have the testbench set CTRL.GATES_OPEN, which holds every
# gate open and leaves the latches unchecked.
unset TK_GATES

# Run the test
start=$(date +%s)
bash tools/sim_cocotb.sh -b "$work" -t "$top" -m "$module" -f "$work/gls.f" -s 1 \
  -- -nospecify --threads "$threads" >"$work/run.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
grep -E 'INFO +cocotb\.'"$top"' |ERROR|FAIL|PASS ' "$work/sim.log" | grep -v 'VPI: Cannot' | tail -n 40
if grep -q 'clock gate .* holds' "$work/sim.log"; then
  fail "$(grep -c 'clock gate .* holds' "$work/sim.log") unknown clock-gate states after reset, first:" \
    "$(grep -m1 -o 'clock gate .* holds.*' "$work/sim.log")"
fi
((rc == 0)) || fail "simulator run exited $rc after $seconds s (see $work/run.log)"

# Check that every gate was watched
summary=$(grep -o 'gate watch: [0-9]* of [0-9]* gates checked' "$work/sim.log" | tail -1)
[[ -n $summary ]] || fail "no gate watch summary in $work/sim.log"
echo "$summary"
read -r armed bound < <(awk '{ print $3, $5 }' <<<"$summary")
((bound > 0 && armed == bound)) || fail "$summary, after $seconds s"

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
echo "PASS gls $name: $module on $netlist, $armed clock gates watched, in $seconds s"
