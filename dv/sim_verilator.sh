#!/usr/bin/env bash
# Cocotb run on Verilator with coverage
#
#   dv/sim_verilator.sh -b BUILD_DIR -t TOPLEVEL -m TEST_MODULE -f FILELIST [-f ...]
#                       [-D NAME[=VALUE]]... [-G NAME=VALUE]... [-s SEED] [-r SEED]
#                       [-M MODEL_DIR] [-j JOBS] [-B | -R] [-- PLUSARGS...]
#
# The arguments are those of the simulator's script in tools/ (-r draws every
# variable at random before reset instead of zero) and these:
#   -M  folder of the Verilated model (default BUILD_DIR/model), which runs of
#       the same toplevel, files, defines and parameters can share
#   -j  parallel compile jobs (default: nproc)
#   -B  build the model only
#   -R  run on the model in MODEL_DIR, which must have been built by the same command
# Run from the repository root. A run leaves results.xml, sim.log and
# coverage.dat in BUILD_DIR, and a build leaves build.log in MODEL_DIR.
set -euo pipefail

build= top= module= seed= random_state= model= jobs= stage=all
srcs=() defs=() params=() extra=()
while (($#)); do
  case "$1" in
    -b) build=$2; shift 2 ;;
    -t) top=$2; shift 2 ;;
    -m) module=$2; shift 2 ;;
    -f) srcs+=(-f "$2"); shift 2 ;;
    -D) defs+=("-D$2"); shift 2 ;;
    -G) params+=("-G$2"); shift 2 ;;
    -s) seed=$2; shift 2 ;;
    -r) random_state=$2; shift 2 ;;
    -M) model=$2; shift 2 ;;
    -j) jobs=$2; shift 2 ;;
    -B) stage=build; shift ;;
    -R) stage=run; shift ;;
    --) shift; extra=("$@"); break ;;
    *) echo "sim_verilator.sh: unknown argument '$1'" >&2; exit 2 ;;
  esac
done
if [[ -z $build || -z $top || ${#srcs[@]} -eq 0 || ( -z $module && $stage != build ) ]]; then
  echo "usage: sim_verilator.sh -b BUILD_DIR -t TOPLEVEL -m TEST_MODULE -f FILELIST ..." >&2
  exit 2
fi

root=$(pwd)
PYTHON=${PYTHON:-python3}
VERILATOR=${VERILATOR:-verilator}
jobs=${jobs:-$(nproc)}
mkdir -p "$build"
build=$(cd "$build" && pwd)
model=${model:-$build/model}
mkdir -p "$model"
model=$(cd "$model" && pwd)

cfg() { "$PYTHON" -m cocotb_tools.config "$@"; }
lib_dir=$(cfg --lib-dir)
main_cpp=$(cfg --share)/lib/verilator/verilator.cpp

# Make only the toplevel's own signals visible to cocotb
# The tests drive and read the ports, and a design made public throughout
# compiles to more C++ and runs slower.
printf '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' "$top" > "$model/ports.vlt"

# Make the shared units' nets readable under tk_top
# The top-level tests watch a few of them, and they sit one level down.
if [[ $top == tk_top ]]; then
  printf 'public_flat_rd -module "tk_subsys" -var "*"\n' >> "$model/ports.vlt"
fi

# Make the whole design readable under a testbench top from dv/tests
# Such tests watch the unit's internal state as well as its ports.
if [[ " ${srcs[*]} " == *" dv/tests/"* ]]; then
  printf 'public_flat_rd -module "*" -var "*"\n' >> "$model/ports.vlt"
fi

# Let the wrap tests deposit the cycle counter
# dv/tests/tk_wrap.py writes the scheduler's counter and every register loaded
# from it on each cycle, and reads the scheduler's state to see that it is idle.
wrap_modules=()
if [[ $top == tk_top || " ${srcs[*]} " == *" dv/tests/"* ]]; then
  wrap_modules=(tk_sched tk_sched_base tk_sched_list tk_sched_plan tk_sched_reject
                tk_sched_release tk_sched_dispatch tk_sched_check tk_out tk_out_stream)
elif [[ $top == tk_out ]]; then
  wrap_modules=(tk_out_stream)
fi
for wrap_module in "${wrap_modules[@]}"; do
  printf 'public_flat_rw -module "%s" -var "*"\n' "$wrap_module" >> "$model/ports.vlt"
done

# Pass the clock through every clock gate
# With the gate cell's latch model, the core checker's a_read_copy fires in
# Verilator runs with the gates working, though no simulator run does, with
# the gates working or held open. Every gated flop keeps its own enable, so a
# gate that passes the clock changes no line or branch that is reached.
gate_cell=rtl/macros/ICGx1_ASAP7_75t_R.sv
lists=()
for ((i = 0; i < ${#srcs[@]}; i += 2)); do
  list=${srcs[i+1]}
  if grep -qx "$gate_cell" "$list"; then
    sed "s#^$gate_cell\$#dv/coverage_gate_cell.sv#" "$list" > "$model/$(basename "$list")"
    list=$model/$(basename "$list")
  fi
  lists+=(-f "$list")
done
srcs=("${lists[@]}")

# Toggle coverage stays off: line coverage (blocks and branches of if and
# case) and the checkers' cover properties are what the report reads.
cmd=("$VERILATOR" --cc --exe --vpi -Mdir "$model" --prefix Vtop -o Vtop
     --top-module "$top" --timescale 1ns/1ps
     --coverage-line --coverage-user --assert --x-initial unique
     -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator"
     rtl/lint_waivers.vlt "$model/ports.vlt" "${srcs[@]}" "${defs[@]}" "${params[@]}"
     "$main_cpp")

# Build the model
if [[ $stage != run ]]; then
  echo "sim_verilator.sh: building $top in $model"
  rm -f "$model/command.txt" "$model/Vtop"
  {
    echo "+ ${cmd[*]}"
    "${cmd[@]}"
    # Compile with -O1 rather than the default -Os to shorten the build of the
    # large generated files; the run time is spent mostly in Python.
    make -C "$model" -f Vtop.mk -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1
  } > "$model/build.log" 2>&1 || {
    grep -E '%(Error|Warning)' "$model/build.log" >&2 || tail -20 "$model/build.log" >&2
    echo "sim_verilator.sh: build of $top failed, see $model/build.log" >&2
    exit 1
  }
  printf '%s\n' "${cmd[@]}" > "$model/command.txt"
  echo "sim_verilator.sh: built $top"
fi
[[ $stage == build ]] && exit 0

# Refuse a model built from other files or settings
if [[ ! -x $model/Vtop ]] || ! printf '%s\n' "${cmd[@]}" | cmp -s - "$model/command.txt"; then
  echo "sim_verilator.sh: no model of this build in $model" >&2
  exit 1
fi

rm -f "$build/results.xml" "$build/coverage.dat"
export PYGPI_PYTHON_BIN=$(cfg --python-bin)
export GPI_USERS="$(cfg --libpython);$(cfg --pygpi-entry-point)"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export TOPLEVEL_LANG=verilog
export COCOTB_TRUST_INERTIAL_WRITES=${COCOTB_TRUST_INERTIAL_WRITES:-1}
export TK_BUILD_DIR=$build
[[ -n $seed ]] && export COCOTB_RANDOM_SEED=$seed
export PYTHONPATH="$root/dv/tests:$root/dv/model:$root/dv:$root${PYTHONPATH:+:$PYTHONPATH}"
export PYTHONDONTWRITEBYTECODE=1

# Run the test module
# Verilator starts every variable at zero, or at random with -r, and has no X.
state_args=()
[[ -n $random_state ]] && state_args=(+verilator+rand+reset+2 "+verilator+seed+$random_state")
run=("$model/Vtop" "+verilator+coverage+file+$build/coverage.dat" "${state_args[@]}" "${extra[@]}")
echo "+ ${run[*]}" > "$build/sim.log"
set +e
"${run[@]}" >> "$build/sim.log" 2>&1
rc=$?
set -e
cat "$build/sim.log"
if ((rc != 0)); then
  echo "sim_verilator.sh: model exited $rc" >&2
  exit "$rc"
fi
for out in results.xml coverage.dat; do
  if [[ ! -s $build/$out ]]; then
    echo "sim_verilator.sh: no $out in $build" >&2
    exit 1
  fi
done
