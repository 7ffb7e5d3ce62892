#!/usr/bin/env bash
# Timing of tk_top from the routed blocks
#
#   tools/top_timing.sh        (layouts of make pnr in PNR_BUILD/tk_core and PNR_BUILD/tk_subsys)
#
# PNR_BUILD is build/pnr unless set.
# CORE_RESULTS and SUBSYS_RESULTS name other results folders of the flow.
# PNR_TOP_MODELS=1 first extracts a timing model of each block at WC and BC
# and times tk_top from the models, in build/pnr/tk_top_models.
set -uo pipefail

root=$(pwd)
STA_CMD=${STA_CMD:-sta}
YOSYS=${YOSYS:-yosys}
PYTHON=${PYTHON:-python3}
flist=${SYNTH_FLIST:-rtl/tk_top.f}
use_models=${PNR_TOP_MODELS:-0}
mkdir -p "${PNR_BUILD:-build/pnr}"
pnr_build=$(cd "${PNR_BUILD:-build/pnr}" && pwd)
core=${CORE_RESULTS:-$pnr_build/tk_core/results/asap7/tk_core/base}
subsys=${SUBSYS_RESULTS:-$pnr_build/tk_subsys/results/asap7/tk_subsys/base}
if [[ $use_models == 1 ]]; then
  work=$pnr_build/tk_top_models
  label="pnr tk_top from models"
else
  work=$pnr_build/tk_top
  label="pnr tk_top"
fi
libdir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

fail() { echo "FAIL $label: $*" >&2; exit 1; }

# Check the inputs
[[ -n ${FLOW_HOME:-} && -d $libdir ]] || fail "no ASAP7 platform under FLOW_HOME"
command -v "$STA_CMD" >/dev/null || fail "$STA_CMD not found on PATH"
command -v "$YOSYS" >/dev/null || fail "$YOSYS not found on PATH"
needed=(6_final.v 6_final.spef)
[[ $use_models == 1 ]] && needed+=(6_final.sdc)
for folder in "$core" "$subsys"; do
  for file in "${needed[@]}"; do
    [[ -s $folder/$file ]] || fail "no $folder/$file (run make pnr PNR_BLOCK=tk_core or tk_subsys)"
  done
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
# The reader turns a loop variable of tk_core into a parameter of the boxed
# instances, and the timer's netlist reader takes no parameters, so both
# boxes lose theirs.
rm -rf "$work"
mkdir -p "$work"
echo "$label: netlist of tk_top, log in $work/top_netlist.log"
$YOSYS -q -l "$work/top_netlist.log" -m slang -p "read_slang --top tk_top \
  --blackboxed-module tk_core --blackboxed-module tk_subsys ${macros[*]} ${files[*]}; \
  hierarchy -top tk_top; opt_clean; setparam -unset CORES tk_top/t:tk_subsys; setparam -unset l tk_top/t:tk_core; write_verilog -noattr -noexpr -selected $work/tk_top.v" \
  || fail "no netlist of tk_top (see $work/top_netlist.log)"

# Run the timer on one script and stop at its first error
run_sta() {
  local step=$1 script=$2 log=$3 start rc
  echo "$label: $step, log in $log"
  start=$(date +%s)
  $STA_CMD -no_splash -exit "$script" >"$log" 2>&1
  rc=$?
  echo "$label: $step took $(($(date +%s) - start)) s"
  if ((rc != 0)) || grep -q '^Error' "$log"; then
    grep -E '^Error|error' "$log" | head -20
    fail "$step exited with $rc (see $log)"
  fi
}

# Extract a model of each block at WC and BC
start=$(date +%s)
models=
if [[ $use_models == 1 ]]; then
  models=$work/models
  for job in tk_core:$core tk_subsys:$subsys; do
    block=${job%%:*}
    LIB_DIR=$libdir BLOCK=$block BLOCK_RESULTS=${job#*:} MODEL_DIR=$models \
      run_sta "models of $block" "$root/pnr/block_model.tcl" "$work/model_$block.log"
    grep -h "^block_model: $block done" "$work/model_$block.log" || fail "no end line in $work/model_$block.log"
  done
fi

# Time tk_top
TK_ROOT=$root LIB_DIR=$libdir TOP_NETLIST=$work/tk_top.v TOP_MODELS=$models \
  CORE_RESULTS=$core SUBSYS_RESULTS=$subsys TOP_REPORTS=$work \
  run_sta "timing of tk_top" "$root/pnr/top_timing.tcl" "$work/timing.log"
end=$(date +%s)
echo "run_time_s $((end - start))" >"$work/run_time.txt"

# Judge the figures
$PYTHON "$root/pnr/top_figures.py" --reports "$work" ${models:+--models}
