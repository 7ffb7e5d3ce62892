#!/usr/bin/env bash
# Mutant draws of the whole block: thirty rows across the units, each with the
# test that must catch it. Rows already in the table are kept. The second draw
# replaces the four rows whose lines the fast-node core removed.
set -euo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.."
python3 dv/mutants/draw.py --seed 1 \
  --unit tk_walk=core:2 --unit tk_llrpe=core:3 --unit tk_psum=core:2 \
  --unit tk_sort=core:3 --unit tk_crc=core:3 --unit tk_fset=fset:3 \
  --unit tk_sched=sched:4 --unit tk_llrbuf=top:2 --unit tk_rrec=top:2 \
  --unit tk_regs=top:3 --unit tk_out=top:3
python3 dv/mutants/draw.py --seed 2 \
  --unit tk_walk=core:1 --unit tk_sort=core:1 --unit tk_crc=core:2
# The third draw replaces the two scheduler rows whose lines the admission
# rework removed.
python3 dv/mutants/draw.py --seed 3 --unit tk_sched=sched:2
# The fourth draw plants faults in the gate control of clock gating, one line of each unit,
# each caught by a test that watches the gates or by the bound checkers.
python3 dv/mutants/draw.py --gate --seed 4 \
  --unit tk_core=core_gating:1 --unit tk_walk=core_gating:1 --unit tk_psum=core_gating:1 \
  --unit tk_sort=core_gating:1 --unit tk_crc=core_gating:1 --unit tk_sched=top_gating_idle:1 \
  --unit tk_regs=top_gating_registers:1
# The fifth draw replaces M03, whose line went with the gated channel-buffer writes, and adds
# the gate-control row of tk_llrpe.
python3 dv/mutants/draw.py --seed 5 --unit tk_llrpe=core:1
python3 dv/mutants/draw.py --gate --seed 5 --unit tk_llrpe=core_gating:1
