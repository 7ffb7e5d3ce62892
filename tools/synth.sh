#!/usr/bin/env bash
# Synthesis of one top at the slow corner
#
#   tools/synth.sh TOP [FILELIST]        (FILELIST defaults to rtl/tk_top.f)
#
# SYNTH_STAGES=1 also writes the inner stages to build/synth/TOP/stages for
# the equivalence check. SYNTH_KEEP names modules that stay modules of their
# own, with the ports of the RTL and no logic moved across them; the list is
# written to keep.txt beside the netlist. SYNTH_LEVELS names modules that stay
# levels of the netlist without fixed ports, as the layout of tk_subsys takes
# them. SYNTH_BUILD moves the folders of every top (build/synth), and
# SYNTH_OUT names this top's folder outright.
set -uo pipefail

top=${1:?top module}
flist=${2:-rtl/tk_top.f}
SYNTH_CMD=${SYNTH_CMD:-gatesyn}
sdc=syn/tk_top.sdc
outdir=${SYNTH_OUT:-${SYNTH_BUILD:-build/synth}/$top}
threads=${SYNTH_THREADS:-$(nproc)}

fail() { echo "FAIL synth $top: $*" >&2; exit 1; }

# Check the inputs
[[ -f $flist ]] || fail "no file list $flist"
[[ -f $sdc ]] || fail "no constraints $sdc"
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7/lib/NLDM ]] \
  || fail "no ASAP7 platform under FLOW_HOME"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Pick the SS RVT cells of the WC corner, then the memory macros
# The cells come first because the first library sets the time unit.
libs=(
  "$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$libdir/fakeram_256x128.lib"
  "$libdir/fakeram7_256x256.lib"
  "$libdir/fakeram_256x64.lib"
)
for lib in "${libs[@]}"; do [[ -f $lib ]] || fail "missing library $lib"; done

# Expand the file list, nested lists included
files=()
expand() {
  local line words
  [[ -f $1 ]] || fail "no file list $1"
  while read -r line; do
    line=${line%%//*}
    line=${line%%#*}
    read -ra words <<<"$line"
    ((${#words[@]})) || continue
    if [[ ${words[0]} == -f || ${words[0]} == -F ]]; then
      expand "${words[1]}"
    else
      [[ -f ${words[0]} ]] || fail "file list names missing ${words[0]}"
      files+=("${words[0]}")
    fi
  done <"$1"
}
expand "$flist"
((${#files[@]})) || fail "file list $flist names no source"
grep -qE "^[[:space:]]*module[[:space:]]+$top\b" "${files[@]}" \
  || fail "no module $top in $flist"

# Run synthesis
rm -rf "$outdir"; mkdir -p "$outdir"
log=$outdir/synth.log
echo "synth $top: ${#files[@]} sources from $flist, log in $log"
stage_args=()
[[ ${SYNTH_STAGES:-0} == 1 ]] && stage_args=(-stages "$outdir/stages")
keep=(${SYNTH_KEEP:-})
((${#keep[@]})) && stage_args+=(-keep "${keep[@]}")
levels=(${SYNTH_LEVELS:-})
((${#levels[@]})) && stage_args+=(-levels "${levels[@]}")
echo "${keep[*]}" >"$outdir/keep.txt"
$SYNTH_CMD --run-record "$outdir/run.json" tools/synth.tcl \
  "$top" "$outdir" "$sdc" "$threads" "${stage_args[@]}" -libs "${libs[@]}" -files "${files[@]}" >"$log" 2>&1
rc=$?
if ((rc != 0)); then
  grep -E 'ERROR|Error' "$log" | head -20
  fail "synthesis exited with $rc (see $log)"
fi

# Read the figures
field() {
  local value
  value=$(awk -v key="$2" 'index($0, key " ") == 1 { print $NF; exit }' "$outdir/$1")
  [[ -n $value && $value != none ]] || fail "no '$2' in $outdir/$1"
  echo "$value"
}
wns=$(field results.rpt "worst slack") || exit 1
tns=$(field results.rpt "total negative slack") || exit 1
cells=$(field results.rpt cells) || exit 1
area=$(field results.rpt area) || exit 1
[[ -s $outdir/$top.v ]] || fail "no netlist"

# Check the clock gates
# A barred cell left in the netlist would not be sized by the layout.
if grep -q 'OUT-012' "$log"; then
  grep 'OUT-012' "$log" | head -5
  fail "the netlist holds barred cells"
fi
gates=$(awk '/^clock gates / { print $3; exit }' "$outdir/gating.rpt" 2>/dev/null)
[[ -n $gates ]] || fail "no gate count in $outdir/gating.rpt"
placed=$(grep -cE '^ *ICG[^ ]*_ASAP7_75t_R ' "$outdir/$top.v")
((placed == gates)) || fail "$gates clock gates timed, but $placed in the netlist"
gating=none
if ((gates > 0)); then
  gating=$(awk '/^Endpoint .*\/ENA, slack / { v = $4; sub(/,$/, "", v); print v; exit }' "$outdir/gating.rpt")
  [[ -n $gating ]] || fail "no clock-gating check in $outdir/gating.rpt"
fi

# List the worst paths
paths=$(awk '
  /^Endpoint / { end = $2; sub(/,$/, "", end) }
  /^Startpoint / { start = $2; sub(/,$/, "", start) }
  /slack \((VIOLATED|violated|MET|met)\)/ { printf "  %10.1f  %s -> %s\n", $1, start, end }
' "$outdir/timing.rpt")
[[ -n $paths ]] || fail "no path in $outdir/timing.rpt"
estimate=$(grep -m1 -o 'FLOW-040\] .*' "$log" | sed 's/^FLOW-040\] //')
[[ -n $estimate ]] || fail "no layout estimate in $log"
if [[ $estimate =~ met\ with\ ([0-9.]+)\ ps ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[1]}
else
  fail "no slack in the layout estimate: $estimate"
fi

# Print the summary
{
  echo "top       $top"
  echo "wns_ps    $wns"
  echo "tns_ps    $tns"
  echo "cells     $cells"
  echo "area_um2  $area"
  echo "estimated_slack_ps  $estimate_slack"
  echo "estimate  $estimate"
  echo "clock_gates  $gates"
  echo "gating_slack_ps  $gating"
  echo "worst paths (slack ps, start -> end):"
  echo "$paths"
} | tee "$outdir/summary.txt"
verdict=met
[[ $wns == -* ]] && verdict="missed by ${wns#-} ps"
echo "synth $top done: WNS $wns ps, TNS $tns ps, $cells cells, area $area um2, clock $verdict" \
  "(estimated slack after layout $estimate_slack ps), $gates clock gates (worst gating slack $gating ps)"
