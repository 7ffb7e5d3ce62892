#!/usr/bin/env bash
# Compile a file list with Poppy and run one cocotb test module on one toplevel.
#
#   tools/sim_cocotb.sh -b BUILD_DIR -t TOPLEVEL -m TEST_MODULE -f FILELIST [-f ...]
#                       [-D NAME[=VALUE]]... [-G NAME=VALUE]... [-s SEED] [-r SEED]
#                       [-- SIM_ARGS...]
#
# -r SEED starts every flop and memory of the toplevel from a random value
# drawn with SEED instead of X.
#
# Run from the repository root (file lists name paths from there). Leaves
# BUILD_DIR/results.xml (cocotb's JUnit report) and BUILD_DIR/sim.log. Poppy
# exits 0 when a cocotb test fails, so callers judge the run by results.xml;
# this script exits non-zero when the simulator does, or when results.xml
# is missing.
#
# Environment: PYTHON (default python3) is the Python that cocotb runs in;
# SIM_CMD (default "poppy sim") the simulator command; COCOTB_* variables of
# the caller pass through.
set -euo pipefail

build= top= module= seed= random_state=
srcs=() defs=() params=() extra=()
while (($#)); do
  case "$1" in
    -b) build=$2; shift 2 ;;
    -t) top=$2; shift 2 ;;
    -m) module=$2; shift 2 ;;
    -f) srcs+=(-f "$2"); shift 2 ;;
    -D) defs+=("-D" "$2"); shift 2 ;;
    -G) params+=("-G" "$2"); shift 2 ;;
    -s) seed=$2; shift 2 ;;
    -r) random_state=$2; shift 2 ;;
    --) shift; extra=("$@"); break ;;
    *) echo "sim_cocotb.sh: unknown argument '$1'" >&2; exit 2 ;;
  esac
done
if [[ -z $build || -z $top || -z $module || ${#srcs[@]} -eq 0 ]]; then
  echo "usage: sim_cocotb.sh -b BUILD_DIR -t TOPLEVEL -m TEST_MODULE -f FILELIST ..." >&2
  exit 2
fi

root=$(pwd)
PYTHON=${PYTHON:-python3}
SIM_CMD=${SIM_CMD:-poppy sim}
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml"

cfg() { "$PYTHON" -m cocotb_tools.config "$@"; }
vpi_lib=$(cfg --lib-name-path vpi icarus)
export PYGPI_PYTHON_BIN=$(cfg --python-bin)
export GPI_USERS="$(cfg --libpython);$(cfg --pygpi-entry-point)"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export TK_BUILD_DIR=$build
[[ -n $seed ]] && export COCOTB_RANDOM_SEED=$seed
export PYTHONPATH="$root/dv/tests:$root/dv/model:$root/dv:$root${PYTHONPATH:+:$PYTHONPATH}"
export PYTHONDONTWRITEBYTECODE=1

seed_args=()
[[ -n $seed ]] && seed_args=(--seed "$seed")
[[ -n $random_state ]] && seed_args+=(--two-state="random:$random_state" --two-state-module "$top")
cmd=($SIM_CMD "${srcs[@]}" "${defs[@]}" "${params[@]}" --top "$top" --timescale 1ns/1ps
     -vpi "$vpi_lib" "${seed_args[@]}" "${extra[@]}")
echo "+ ${cmd[*]}" > "$build/sim.log"
set +e
"${cmd[@]}" >> "$build/sim.log" 2>&1
rc=$?
set -e
cat "$build/sim.log"
if ((rc != 0)); then
  echo "sim_cocotb.sh: simulator exited $rc" >&2
  exit "$rc"
fi
if [[ ! -s $build/results.xml ]]; then
  echo "sim_cocotb.sh: no results.xml in $build" >&2
  exit 1
fi
