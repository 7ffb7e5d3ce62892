#!/usr/bin/env bash
# Power of the routed tk_core from RTL activity
set -uo pipefail

root=$(pwd)
PYTHON=${PYTHON:-python3}

# Report power with laypnr, not sta. On ASAP7 cells sta 3.1.0 spent about 4 ms
# of CPU per cell in report_power (61 s for the 15,000 cells of tk_sort, where
# laypnr took 0.3 s), which would be half an hour for each run of tk_core.
PNR_CMD=${PNR_CMD:-laypnr}
build=${POWER_BUILD:-build/power}

# Take the routed netlist, or the files named, an empty POWER_SPEF meaning none
# The constraints and parasitics default to the files beside the netlist, so a
# netlist named alone is never paired with the parasitics of another layout.
results=${CORE_RESULTS:-${PNR_BUILD:-build/pnr}/tk_core/results/asap7/tk_core/base}
netlist=${POWER_NETLIST:-$results/6_final.v}
sdc=${POWER_SDC:-${netlist%.v}.sdc}
spef=${POWER_SPEF-${netlist%.v}.spef}

# Run every scenario with the gates working and forced open, unless told fewer
scenarios=${POWER_SCENARIOS:-idle decode_l2 decode_l8}
settings=${POWER_GATES:-working open}
lib_dir=${LIB_DIR:-$FLOW_HOME/platforms/asap7/lib/NLDM}
mkdir -p "$build"
build=$(cd "$build" && pwd)
start=$(date +%s)

fail() {
  echo "FAIL power: $*"
  exit 1
}

# Check the layout before spending time on the simulations
for file in "$netlist" "$sdc" ${spef:+"$spef"}; do
  [[ -s $file ]] || fail "no $file (the routed tk_core comes from make pnr PNR_BLOCK=tk_core)"
done
netlist=$(realpath "$netlist")
sdc=$(realpath "$sdc")
[[ -n $spef ]] && spef=$(realpath "$spef")
grep -qE '^ *ICG[A-Za-z0-9]*_ASAP7_75t_R ' "$netlist" \
  || fail "no clock gate in $netlist, which is not a layout of the gated tk_core"
echo "power: netlist $netlist"
echo "power: constraints $sdc"
echo "power: parasitics ${spef:-none}"

# Simulate each scenario with a VCD dump and tabulate its activity
runs=()
for scenario in $scenarios; do
  for gates in $settings; do
    run=$build/${scenario}_$gates
    rm -rf "$run"
    mkdir -p "$run"
    echo "RUN  power activity $scenario, gates $gates"
    begin=$(date +%s)
    TK_POWER_SCENARIO=$scenario TK_GATES=$gates PYTHONPATH="$root/dv/power" \
      /usr/bin/time -f "%e s %M kB" -o "$run/sim.time" \
      bash tools/sim_cocotb.sh -b "$run" -t tk_core -m test_power_activity -f rtl/tk_sim.f \
        -- -vcd "$run/activity.vcd" +vcd_arrays > "$run/run.log" 2>&1
    rc=$?
    if ((rc != 0)) || ! grep -q 'failures="0"' "$run/results.xml" 2>/dev/null \
       || grep -q '<failure\|<error' "$run/results.xml"; then
      fail "simulation of $scenario with gates $gates failed (rc $rc; see $run/run.log)"
    fi
    [[ -s $run/activity.vcd && -s $run/window.json ]] \
      || fail "simulation of $scenario with gates $gates left no activity in $run"
    "$PYTHON" dv/power/vcd_activity.py "$run/activity.vcd" "$run/window.json" \
      "$run/activity.tsv" || fail "no activity table for $scenario with gates $gates"
    [[ ${POWER_KEEP_VCD:-0} == 1 ]] || rm -f "$run/activity.vcd"
    echo "     simulated in $(($(date +%s) - begin)) s, $(cat "$run/sim.time")"
    runs+=("$scenario:$gates:$run/activity.tsv")
  done
done

# Annotate the routed netlist and report power at WC
echo "RUN  power analysis of ${#runs[@]} runs"
reports=$build/reports
mkdir -p "$reports"
TK_ROOT=$root LIB_DIR=$lib_dir POWER_NETLIST=$netlist POWER_SDC=$sdc POWER_SPEF=$spef \
  POWER_RUNS="${runs[*]}" POWER_REPORTS=$reports \
  /usr/bin/time -f "%e s %M kB" -o "$reports/power.time" \
  "$PNR_CMD" -no_init -exit pnr/power.tcl > "$reports/power.log" 2>&1
rc=$?
grep -E '^power:' "$reports/power.log"
if ((rc != 0)) || grep -q '^Error' "$reports/power.log"; then
  grep '^Error' "$reports/power.log" | head -5
  fail "power analysis failed (rc $rc; see $reports/power.log)"
fi
echo "     analysed in $(cat "$reports/power.time")"

"$PYTHON" dv/power/power_table.py "$reports/power.txt" "${runs[@]%:*}" \
  || fail "see $reports/power.txt"
echo "power of $netlist (parasitics ${spef:-none}) took $(($(date +%s) - start)) s"
