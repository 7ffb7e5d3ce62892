#!/usr/bin/env bash
# Timing of tk_top from the routed blocks
#
#   tools/top_timing.sh        (layouts of make pnr in build/pnr/tk_core and build/pnr/tk_subsys)
#
# CORE_RESULTS and SUBSYS_RESULTS name other results folders of the flow.
set -uo pipefail

root=$(pwd)
STA_CMD=${STA_CMD:-sta}
YOSYS=${YOSYS:-yosys}
PYTHON=${PYTHON:-python3}
flist=${SYNTH_FLIST:-rtl/tk_top.f}
work=$root/build/pnr/tk_top
core=${CORE_RESULTS:-$root/build/pnr/tk_core/results/asap7/tk_core/base}
subsys=${SUBSYS_RESULTS:-$root/build/pnr/tk_subsys/results/asap7/tk_subsys/base}

fail() { echo "FAIL pnr tk_top: $*" >&2; exit 1; }

# Check the inputs
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7/lib/NLDM ]] \
  || fail "no ASAP7 platform under FLOW_HOME"
command -v "$STA_CMD" >/dev/null || fail "$STA_CMD not found on PATH"
command -v "$YOSYS" >/dev/null || fail "$YOSYS not found on PATH"
for file in "$core/6_final.v" "$core/6_final.spef" "$subsys/6_final.v" "$subsys/6_final.spef"; do
  [[ -s $file ]] || fail "no $file (run make pnr PNR_BLOCK=tk_core or tk_subsys)"
done
files=()
while read -r line; do
  line=${line%%//*}
  read -ra words <<<"$line"
  ((${#words[@]})) || continue
  [[ ${words[0]} == -* ]] && fail "nested file lists in $flist are not read here"
  files+=("${words[0]}")
done <"$flist"

macros=(rtl/macros/*.sv)

# Write tk_top with the two blocks as black boxes
rm -rf "$work"
mkdir -p "$work"
echo "pnr tk_top: netlist of tk_top, log in $work/top_netlist.log"
$YOSYS -q -l "$work/top_netlist.log" -m slang -p "read_slang --top tk_top \
  --blackboxed-module tk_core --blackboxed-module tk_subsys ${macros[*]} ${files[*]}; \
  hierarchy -top tk_top; opt_clean; setparam -unset CORES tk_top/t:tk_subsys; write_verilog -noattr -noexpr -selected $work/tk_top.v" \
  || fail "no netlist of tk_top (see $work/top_netlist.log)"

# Time tk_top
echo "pnr tk_top: $STA_CMD on the routed blocks, log in $work/timing.log"
start=$(date +%s)
TK_ROOT=$root LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM TOP_NETLIST=$work/tk_top.v \
  CORE_RESULTS=$core SUBSYS_RESULTS=$subsys TOP_REPORTS=$work \
  $STA_CMD -no_splash -exit "$root/pnr/top_timing.tcl" >"$work/timing.log" 2>&1
rc=$?
end=$(date +%s)
echo "run_time_s $((end - start))" >"$work/run_time.txt"
if ((rc != 0)) || grep -q '^Error' "$work/timing.log"; then
  grep -E '^Error|error' "$work/timing.log" | head -20
  fail "timing exited with $rc after $((end - start)) s (see $work/timing.log)"
fi

# Judge the figures
$PYTHON "$root/pnr/top_figures.py" --reports "$work"
