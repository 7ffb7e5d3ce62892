#!/usr/bin/env bash
# Layout of one block with the router
#
#   tools/pnr.sh BLOCK        (config in pnr/BLOCK/config.mk, netlist from make synth)
#
# SYNTH_BUILD (build/synth) holds the netlist, and the run goes to
# PNR_BUILD/BLOCK (build/pnr).
set -uo pipefail

block=${1:?block}
root=$(pwd)
PNR_CMD=${PNR_CMD:-laypnr}
cores=${NUM_CORES:-$(nproc)}
config=$root/pnr/$block/config.mk
synth_build=$(cd "${SYNTH_BUILD:-build/synth}" 2>/dev/null && pwd) || synth_build=$root/${SYNTH_BUILD:-build/synth}
netlist=$synth_build/$block/$block.v
sdc=$root/pnr/$block/$block.sdc
mkdir -p "${PNR_BUILD:-build/pnr}"
work=$(cd "${PNR_BUILD:-build/pnr}" && pwd)/$block
results=$work/results/asap7/$block/base

fail() { echo "FAIL pnr $block: $*" >&2; exit 1; }

# Check the inputs
[[ -f $config ]] || fail "no layout config $config"
[[ -s $netlist ]] || fail "no netlist $netlist (run make synth SYNTH_TOP=$block)"
[[ -f $sdc ]] || fail "no constraints $sdc"
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "no OpenROAD flow under FLOW_HOME"
router=$(command -v "$PNR_CMD") || fail "$PNR_CMD not found on PATH"

# Check that the clock gates stay usable
# The platform bars ICG*, so the block's config must set its own list, or the
# gates that the RTL places would not be sized.
dont_use=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" print-DONT_USE_CELLS 2>/dev/null \
  | sed -n 's/^DONT_USE_CELLS: //p')
[[ -n $dont_use ]] || fail "cannot read DONT_USE_CELLS of $config"
read -ra patterns <<<"$dont_use"
for pattern in "${patterns[@]}"; do
  [[ $pattern == ICG* ]] && fail "DONT_USE_CELLS of $config bars the clock gates ($dont_use)"
done
gates=$(grep -cE '^ *ICG[^ ]*_ASAP7_75t_R ' "$netlist")
echo "pnr $block: $gates clock gates in the netlist, cells barred: $dont_use"

# Start from the synthesis netlist
# The flow's own synthesis step is skipped: its two outputs are put in place
# and named to make with -o, or every call would redo the whole flow.
rm -rf "$work"
mkdir -p "$results"
cp -p "$netlist" "$results/1_2_yosys.v"
cp -p "$sdc" "$results/1_2_yosys.sdc"

# Let the repair spend area for speed in the core (tools/pnr_repair.tcl), and
# repair every block once more on its routed wires (tools/pnr_routed_repair.tcl)
repair_options=(POST_DETAIL_ROUTE_TCL="$root/tools/pnr_routed_repair.tcl")
[[ $block == tk_core ]] && repair_options+=(POST_FLOORPLAN_TCL="$root/tools/pnr_repair.tcl")

# Run the flow to the final report and GDS
log=$work/flow.log
echo "pnr $block: $PNR_CMD on $cores cores, log in $log"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" WORK_HOME="$work" SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$router" NUM_CORES="$cores" "${repair_options[@]}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish >"$log" 2>&1
rc=$?
end=$(date +%s)
echo "run_time_s $((end - start))" >"$work/run_time.txt"
if ((rc != 0)); then
  grep -E '^\[ERROR|^Error|Error [0-9]' "$log" | head -20
  fail "flow exited with $rc after $((end - start)) s (see $log)"
fi
echo "pnr $block done in $((end - start)) s"
