#!/usr/bin/env bash
# Equivalence check of one netlist against the RTL
#
#   tools/eqcheck.sh NAME TOP NETLIST [HINTS_DIR] [FILELIST]
#
# Proves NETLIST (synthesized or routed) equal to module TOP of FILELIST
# (default rtl/tk_top.f) with eqcheck. HINTS_DIR is the folder that
# synthesis wrote with SYNTH_STAGES=1. Work folder: build/eqcheck/NAME.
# Only eqcheck's exit 0 is a pass; no answer (2) and every other exit fail.
#
# Environment: EQCHECK_CMD (eqcheck), EQCHECK_BUDGET_S (3600),
# EQCHECK_THREADS (3), EQCHECK_MEM_GB (budget_rss_gb; none when empty),
# EQCHECK_OUT (where the work folders go, build/eqcheck), EQCHECK_IGNORED
# (cell name patterns to drop, such as the routed netlist's tap and fill
# cells), EQCHECK_GOLDEN_NETLIST (a netlist, such as the one the layout started
# from, proved against in place of the RTL, register by register and without
# hints), EQCHECK_CONTROL_RULE_OFF (tops whose job drops the check for pulses
# on clocks and clears when proved whole against the RTL; the pass line then
# says so), EQCHECK_BOXES (modules of a netlist that keeps its hierarchy, taken
# as black boxes on both sides and compared at their pins only),
# EQCHECK_CLOCKS (the clock inputs of TOP; by default its inputs named clk and
# clk_*), EQCHECK_GATE_TEST (an input of TOP that forces every clock gate
# open: the netlist with it tied to 1 is proved against the same netlist with
# it tied to 0, from reset).
set -uo pipefail

name=${1:?job name}
top=${2:?top module}
netlist=${3:?netlist}
hints=${4:-}
flist=${5:-rtl/tk_top.f}
EQCHECK_CMD=${EQCHECK_CMD:-eqcheck}
REF_CMD=${REF_CMD:-gatesyn ref}
budget=${EQCHECK_BUDGET_S:-3600}
threads=${EQCHECK_THREADS:-3}
mem_gb=${EQCHECK_MEM_GB:-}
ignored=${EQCHECK_IGNORED:-}
golden_net=${EQCHECK_GOLDEN_NETLIST:-}
boxes=(${EQCHECK_BOXES:-})
gate_test=${EQCHECK_GATE_TEST:-}
PYTHON=${PYTHON:-python3}

# Keep the control rule for a proof against a netlist
# Paired registers give the reset synchronizer's flip-flop its namesake as
# partner, so the rule needs no exception there.
control_rule=
if [[ -z $golden_net ]] && ((${#boxes[@]} == 0)); then
  for t in ${EQCHECK_CONTROL_RULE_OFF:-}; do [[ $t == "$top" ]] && control_rule=off; done
fi

# Drop the control rule for a top of EQCHECK_CONTROL_RULE_OFF_ANY in every job
# The retimed reset flip-flop of tk_core finds no partner in the RTL even with
# the units boxed, and the two syntheses of tk_llrpe gate a path copy's data
# differently, so their paired link sees pulses that the golden lacks.
for t in ${EQCHECK_CONTROL_RULE_OFF_ANY:-}; do [[ $t == "$top" ]] && control_rule=off; done

fail() { echo "FAIL eqcheck $name: $*"; exit 1; }

# Check the inputs
[[ -f $flist ]] || fail "no file list $flist"
[[ -s $netlist ]] || fail "no netlist $netlist"
[[ -z $hints || -d $hints ]] || fail "no hints folder $hints"
[[ -z $golden_net || -s $golden_net ]] || fail "no golden netlist $golden_net"
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7/lib/NLDM ]] \
  || fail "no ASAP7 platform under FLOW_HOME"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
cells=(
  "$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macros=(
  "$libdir/fakeram_256x128.lib"
  "$libdir/fakeram7_256x256.lib"
  "$libdir/fakeram_256x64.lib"
)
for lib in "${cells[@]}" "${macros[@]}"; do [[ -f $lib ]] || fail "missing library $lib"; done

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

# Make the work folder
# The checker refuses paths through symbolic links and inputs in its own
# folder, so it runs in the resolved folder with every input copied below it.
out=${EQCHECK_OUT:-build/eqcheck}
mkdir -p "$out" || fail "cannot make $out"
work=$(cd "$out" && pwd -P)/$name
rm -rf "$work"
mkdir -p "$work/in"

# Keep only the top and the modules below it
# A unit of a block netlist is then read without the rest of the block, which
# would otherwise cost the checker memory and parse time.
cut_to_top() {
  awk -v top="$top" '
    FNR == NR {
      if ($1 == "module") { name = $2; sub(/[(;].*$/, "", name); defined[name] = 1; current = name; next }
      if ($1 == "endmodule") { current = ""; next }
      if (current != "" && $0 ~ /^[ \t]+[A-Za-z_\\]/) used[current SUBSEP $1] = 1
      next
    }
    FNR == 1 {
      if (!(top in defined)) { print "no module " top > "/dev/stderr"; exit 1 }
      need[top] = 1
      for (changed = 1; changed;) {
        changed = 0
        for (pair in used) {
          split(pair, names, SUBSEP)
          if ((names[1] in need) && (names[2] in defined) && !(names[2] in need)) { need[names[2]] = 1; changed = 1 }
        }
      }
    }
    /^module[ \t]/ { name = $2; sub(/[(;].*$/, "", name); inside = 1; skip = !(name in need) }
    !inside || !skip { print }
    /^endmodule/ { inside = 0; skip = 0 }
  ' "$1" "$1" >"$2"
}
cut_to_top "$netlist" "$work/in/net.v" || fail "cannot copy module $top out of $netlist"

# Cut the boxed modules out of the netlist copy
# Their ports then come from the reference's boxes file, as for the macros.
if ((${#boxes[@]})); then
  for box in "${boxes[@]}"; do
    grep -qE "^module[[:space:]]+$box[[:space:]]*[(;]" "$work/in/net.v" || fail "netlist has no module $box to box"
  done
  awk -v names="${boxes[*]}" '
    BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) boxed[list[i]] = 1 }
    /^module[ \t]/ { name = $2; sub(/[(;].*$/, "", name); if (name in boxed) skip = 1 }
    !skip { print }
    skip && /^endmodule/ { skip = 0 }
  ' "$work/in/net.v" >"$work/in/net.cut" && mv "$work/in/net.cut" "$work/in/net.v" || fail "cannot cut the boxes"
fi
if [[ -n $hints && -z $golden_net && -z $gate_test ]]; then
  cp -r "$hints" "$work/in/hints" || fail "cannot copy $hints"
fi
libs_yaml=$(printf "'%s', " "${cells[@]}" "${macros[@]}")

# List the clocks of the top
# A unit takes the gated clocks of its block as inputs of its own, and every
# one of them is a clock of the proof, bit by bit.
if [[ -n ${EQCHECK_CLOCKS:-} ]]; then
  clocks=(${EQCHECK_CLOCKS})
else
  mapfile -t clocks < <(awk -v top="$top" '
    $1 == "module" { name = $2; sub(/[(;].*$/, "", name); inside = (name == top); next }
    inside && $1 == "endmodule" { exit }
    inside && $1 == "input" {
      line = $0; sub(/^[ \t]*input[ \t]*/, "", line); sub(/;.*$/, "", line)
      width = 1; low = 0
      if (match(line, /^\[[0-9]+:[0-9]+\]/)) {
        split(substr(line, 2, RLENGTH - 2), bounds, ":")
        width = bounds[1] - bounds[2] + 1; low = bounds[2]
        line = substr(line, RLENGTH + 1)
      }
      gsub(/[ \t]/, "", line)
      n = split(line, names, ",")
      for (i = 1; i <= n; i++) {
        if (names[i] !~ /^clk(_[A-Za-z0-9_]+)?$/) continue
        if (width == 1) print names[i]
        else for (b = low; b < low + width; b++) print names[i] "[" b "]"
      }
    }' "$work/in/net.v")
fi
((${#clocks[@]})) || fail "no clock input of $top in the netlist (set EQCHECK_CLOCKS)"
clocks_yaml=$(printf "'%s', " "${clocks[@]}")
clocks_yaml="[${clocks_yaml%, }]"

# Drop the control rule where the top has several clocks against the RTL
# The gated clocks of a unit are inputs that the proof cannot relate, so the
# checker refuses to judge pulses between them. A proof that pairs registers
# keeps the rule.
if ((${#clocks[@]} > 1)) && [[ -z $golden_net && -z $gate_test ]]; then
  control_rule=off
  echo "eqcheck $name: ${#clocks[@]} clocks at the ports of $top (${clocks[*]}), so the control rule is off"
fi

# Prove the gated netlist against itself with every gate forced open
# Both copies hold the same cells and register names. Each is wrapped in a
# top without the test input, tied to 1 in the golden and to 0 in the
# candidate. The gates are read as enables of their flip-flops, and both run
# from reset, since a gate may close only in states that the reset reaches.
# A register that the reset leaves unset powers up alike in both, as the two
# copies stand for one chip with the test input set either way.
if [[ -n $gate_test ]]; then
  [[ -z $golden_net ]] || fail "EQCHECK_GATE_TEST and EQCHECK_GOLDEN_NETLIST exclude each other"
  ((${#boxes[@]} == 0)) || fail "EQCHECK_GATE_TEST takes no boxes"

  # Drive a unit's gated clock inputs from clk
  # The checker cannot read a gate as an enable when its clock or enable
  # comes from another clock input, so the unit is proved as if the gates
  # of its block were open. Its own gates stand or fall by the enables of
  # their groups alone, whatever reaches their clock pins.
  clock_ties=$(printf '%s\n' "${clocks[@]}" | sed 's/\[.*$//' | sort -u | grep -vx clk | tr '\n' ' ')
  if [[ -n $clock_ties ]]; then
    printf '%s\n' "${clocks[@]}" | grep -qx clk || fail "no input clk to drive $clock_ties from"
    echo "eqcheck $name: ${clock_ties% } driven from clk in both designs"
    clocks=(clk)
    clocks_yaml="['clk']"
  fi
  for value in 1 0; do
    "$PYTHON" - "$work/in/net.v" "$top" "$gate_test" "$value" "$clock_ties" >"$work/in/tied$value.v" <<'PY' \
      || fail "cannot tie $gate_test in the netlist"
import re
import sys

path, top, port, value, clock_ties = sys.argv[1:]
clock_ties = clock_ties.split()
text = open(path).read()
header = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.M | re.S)
if not header:
    sys.exit(f"no module {top}")
ports = [p.strip() for p in header.group(1).split(",")]
if port not in ports:
    sys.exit(f"no port {port} on {top}")
body = text[header.end():text.index("endmodule", header.end())]
declared = {}
for direction, width, names in re.findall(r"^\s*(input|output)\s*(\[[^\]]*\])?\s*([^;]+);", body, re.M):
    for item in names.split(","):
        declared[item.strip()] = (direction, width)
kept = [p for p in ports if p != port and p not in clock_ties]
missing = [p for p in kept + clock_ties if p not in declared]
if missing:
    sys.exit(f"no direction for {missing[:3]}")
print(text[:header.start()] + text[header.start():].replace("module " + top, "module " + top + "__tied", 1))
print(f"module {top}({', '.join(kept)});")
for item in kept:
    direction, width = declared[item]
    print(f"  {direction} {width + ' ' if width else ''}{item};")
links = [f".{item}({item})" for item in kept]
for item in clock_ties:
    width = declared[item][1]
    bits = int(width[1:-1].split(":")[0]) - int(width[1:-1].split(":")[1]) + 1 if width else 1
    links.append(f".{item}({{{bits}{{clk}}}})" if width else f".{item}(clk)")
print(f"  {top}__tied u_tied ({', '.join(links)}, .{port}(1'b{value}));")
print("endmodule")
PY
  done
  echo "eqcheck $name: $top of $netlist with $gate_test tied to 1 (golden) and to 0 (candidate), from reset"
  {
    echo "input_paths: ['in/tied1.v', 'in/tied0.v']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${libs_yaml%, }]"
    echo "mode: reset"
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: ${EQCHECK_RESET_CYCLES:-2}"
    echo "unset_registers: coupled"
    echo "clock_gates: as_enables"
    echo "clock: $clocks_yaml"
    [[ -n $ignored ]] && echo "ignored_cells: [$ignored]"
    echo "budget_wall_s: $budget"
    [[ -n $mem_gb ]] && echo "budget_rss_gb: $mem_gb"
    echo "threads: $threads"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
    echo "trace_vcd: difference.vcd"
  } >"$work/job.yaml"
fi

# Prove against another netlist when one is named
# Both sides are library cells with the same register names, so the job pairs
# registers one to one and needs neither a reference nor hints.
if [[ -n $gate_test ]]; then
  :
elif [[ -n $golden_net ]]; then
  cut_to_top "$golden_net" "$work/in/golden.v" || fail "cannot copy module $top out of $golden_net"
  echo "eqcheck $name: golden is the netlist $golden_net, not the RTL; registers paired"
  {
    echo "input_paths: ['in/golden.v', 'in/net.v']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${libs_yaml%, }]"
    echo "registers: paired"
    echo "clock: $clocks_yaml"
    [[ -n $ignored ]] && echo "ignored_cells: [$ignored]"
    [[ -n $control_rule ]] && echo "control_rule: $control_rule"
    echo "budget_wall_s: $budget"
    [[ -n $mem_gb ]] && echo "budget_rss_gb: $mem_gb"
    echo "threads: $threads"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } >"$work/job.yaml"
else
  # Write the reference
  echo "eqcheck $name: reference of $top from $flist"
  # Give the cell libraries too, so that a cell placed by the RTL (the clock
  # gate) stays that library cell in the reference, as in the netlist
  lib_args=()
  for lib in "${cells[@]}" "${macros[@]}"; do lib_args+=(--lib "$lib"); done
  for box in "${boxes[@]}"; do lib_args+=(--blackbox "$box"); done
  $REF_CMD --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
    "${files[@]}" >"$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; fail "no reference (see $work/ref.log)"; }
  [[ -s $work/in/ref.v ]] || fail "empty reference"
  grep -q '^stop' "$work/in/ref.findings" && fail "reference stopped: $(grep '^stop' "$work/in/ref.findings")"
  for box in "${boxes[@]}"; do
    grep -qw "$box" "$work/in/ref.v.boxes" || fail "reference boxes file lacks $box"
  done

  # Choose how an x of the reference is judged
  # Reads past the end of an array give x in the RTL and any value in the
  # netlist, so such findings need golden_x: dont_care, and the pass says so.
  golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
    golden_x=dont_care
    echo "eqcheck $name: the reference holds x, judged as don't care:"
    grep -E '^(warning|x|undriven|full_case|parallel_case) ' "$work/in/ref.findings" | sed 's/^/  /'
  fi

  # Write the job
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${libs_yaml%, }]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: $clocks_yaml"
    [[ -n $hints ]] && echo "hints: ['in/hints']"
    [[ -n $ignored ]] && echo "ignored_cells: [$ignored]"
    [[ -n $control_rule ]] && echo "control_rule: $control_rule"
    echo "budget_wall_s: $budget"
    [[ -n $mem_gb ]] && echo "budget_rss_gb: $mem_gb"
    echo "threads: $threads"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } >"$work/job.yaml"
fi

# Run the proof
echo "eqcheck $name: $top against $netlist, budget $budget s${mem_gb:+, $mem_gb GB}, $threads threads, log in $work/eqcheck.log"
start=$(date +%s)
(cd "$work" && $EQCHECK_CMD --config job.yaml) >"$work/run.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
case $rc in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer within the budget" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job, library or reference refused" ;;
  *) verdict="checker could not run (exit $rc)" ;;
esac
grep -h 'Verdict:' "$work/run.log" | sed 's/^.*Verdict: /  /'
# Tell a run that was killed from a real budget: the kernel ends the largest
# process when the shared machine runs out of memory.
if grep -q 'ended by signal 9' "$work/run.log"; then
  echo "  the checker was killed from outside (signal 9), as the kernel does when the machine runs out of memory"
fi

# Read the checker's own figures
# A pass states the registers paired and the peak memory, so a report that
# cannot be read fails the job.
figures=$("$PYTHON" - "$work/report.json" <<'PY' 2>/dev/null
import json, sys
report = json.load(open(sys.argv[1]))
resources = report["resources"]
registers = report.get("registers") or {}
counted = report.get("counted") or {}
unpaired = [len(n) if isinstance(n, list) else n for n in registers.get("unpaired", [0, 0])]
dropped = [len(n) if isinstance(n, list) else n for n in counted.get("instances_dropped", [0, 0])]
print(f"{resources['peak_rss_mb'] / 1024:.1f} {registers.get('paired', 0)} {unpaired[0]} {unpaired[1]}"
      f" {registers.get('renamed_count', 0)} {dropped[0]} {dropped[1]}")
PY
)
read -r peak_gb paired unpaired_golden unpaired_net renamed dropped_golden dropped_net <<<"$figures"

# Say whether the stages served
if [[ -n $hints && -z $golden_net && -z $gate_test ]]; then
  "$PYTHON" -c 'import json, sys; print("  hints:", json.load(open(sys.argv[1])).get("hints", "none"))' \
    "$work/report.json" 2>/dev/null | cut -c1-300
fi

boxed=
((${#boxes[@]})) && boxed=", ${#boxes[@]} modules boxed"
[[ -n $control_rule ]] && boxed="$boxed, control rule off"
((${#clocks[@]} > 1)) && boxed="$boxed, ${#clocks[@]} clocks"
((rc == 0)) && [[ -z $figures ]] && { echo "FAIL eqcheck $name: $verdict, but no readable $work/report.json"; exit 1; }
if ((rc == 0)); then
  if [[ -n $gate_test ]]; then
    echo "PASS eqcheck $name: $verdict with $gate_test at 1 and at 0, clock gates read as enables, from reset," \
      "$seconds s, peak $peak_gb GB"
  elif [[ -n $golden_net ]]; then
    echo "  registers: $paired paired, $renamed of them under another name; unpaired $unpaired_golden in" \
      "the golden and $unpaired_net in the netlist; instances dropped $dropped_golden and $dropped_net"
    echo "PASS eqcheck $name: $verdict to $golden_net, registers paired${control_rule:+, control rule off}, $seconds s, peak $peak_gb GB"
  else
    echo "PASS eqcheck $name: $verdict, golden_x $golden_x$boxed, $seconds s, peak $peak_gb GB"
  fi
else
  echo "FAIL eqcheck $name: $verdict, $seconds s${peak_gb:+, peak $peak_gb GB} (see $work/run.log)"
  exit 1
fi
