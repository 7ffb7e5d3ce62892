# tools.mk: the command lines of the tools, included by the Makefile.
# Every command that names a tool of the flow (simulator, synthesis, router,
# equivalence checker) is set here or in a script beside this file.
# The tool notes beside this file give versions and which tool runs which step.

# Lint: Verilator and slang, run by tools/lint.sh.
VERILATOR   ?= verilator
SLANG       ?= slang
LINT        := bash tools/lint.sh

# Simulation (Poppy). SIM_COCOTB compiles a file list and runs one cocotb
# test module on one toplevel: see tools/sim_cocotb.sh for its arguments.
SIM_CMD     ?= poppy sim
SIM_COCOTB  := bash tools/sim_cocotb.sh

# Elaboration check: gatesyn's lint with the chip rules; refuses latches,
# combinational loops, undriven and multiply driven nets. Macro models are
# trusted (--ours) and kept as black boxes. Run by tools/elab.sh per top.
ELAB_CMD    ?= gatesyn lint --rules chip --no-latches
ELAB        := bash tools/elab.sh

# Synthesis, place and route, equivalence. PNR runs the stock OpenROAD flow
# of FLOW_HOME on one block with laypnr in place of openroad; see tools/pnr.sh.
SYNTH_CMD   ?= gatesyn
PNR_CMD     ?= laypnr
EQCHECK_CMD ?= eqcheck
PNR         := bash tools/pnr.sh
# Timing of tk_top from the routed blocks: a netlist of tk_top from Yosys with
# the blocks as black boxes, then OpenSTA on the routed netlists, or with
# PNR_TOP_MODELS=1 on OpenSTA's timing models of them; see tools/top_timing.sh.
STA_CMD     ?= sta
PNR_TOP     := bash tools/top_timing.sh

# Equivalence of one netlist with its RTL: gatesyn writes the reference,
# eqcheck proves the netlist against it with synthesis' stages as hints.
# Run by tools/eqcheck.sh per netlist. With EQCHECK_GATE_TEST the script
# proves a netlist with every clock gate forced open against itself.
EQCHECK     := bash tools/eqcheck.sh
EQCHECK_BUDGET_S ?= 3600

# Cap the checker's memory on a shared machine. Without a cap the kernel kills
# the largest process when memory runs out, which is usually the checker.
EQCHECK_MEM_GB ?=

# A routed netlist is proved with the ASAP7 tap, fill and decap cells dropped.
# They have no logic pins and no Liberty view, so they cannot change a value.
# The router's final netlist usually leaves them out already; the list keeps
# the job from depending on that, and the pass line names the cells ignored.
EQCHECK_ROUTED_IGNORED ?= 'TAPCELL*', 'FILLER*', 'DECAP*'
EQCHECK_ROUTED := EQCHECK_IGNORED="$(EQCHECK_ROUTED_IGNORED)" bash tools/eqcheck.sh

# tk_subsys clears its registers from its own reset synchronizer, whose flop
# the control rule wants paired one to one and leaves the proof of the whole
# subsystem against the RTL without an answer. The rule is off for that top
# when it is proved whole against the RTL, so pulses on clears go unchecked
# there. With its units boxed (EQCHECK_BOXES), and against a netlist, where
# registers are paired by name, the rule stays on.
EQCHECK_CONTROL_RULE_OFF ?= tk_subsys
# tk_core and tk_llrpe drop the rule in every job, boxed or paired as well:
# see tools/eqcheck.sh for the reason.
EQCHECK_CONTROL_RULE_OFF_ANY ?= tk_core tk_llrpe

# Gate-level simulation: Poppy with the ASAP7 cell models (the clock gates
# included), the macro models and -nospecify, run by tools/gls.sh through
# tools/sim_cocotb.sh. The script binds a watcher into every clock gate.
GLS         := bash tools/gls.sh

export VERILATOR SLANG SIM_CMD ELAB_CMD SYNTH_CMD PNR_CMD STA_CMD EQCHECK_CMD EQCHECK_BUDGET_S \
       EQCHECK_MEM_GB EQCHECK_CONTROL_RULE_OFF EQCHECK_CONTROL_RULE_OFF_ANY

# Fails unless every tool above is on PATH; prints their versions.
.PHONY: tools-check
tools-check:
	@for t in $(VERILATOR) $(SLANG) $(firstword $(SIM_CMD)) $(firstword $(ELAB_CMD)) \
	          $(SYNTH_CMD) $(PNR_CMD) $(EQCHECK_CMD); do \
	  command -v $$t >/dev/null || { echo "ERROR: $$t not found on PATH"; exit 1; }; \
	done
	@$(VERILATOR) --version; $(SLANG) --version | head -1
	@$(firstword $(SIM_CMD)) --version; $(SYNTH_CMD) --version; $(PNR_CMD) --version; $(EQCHECK_CMD) --version

# Coverage: Verilator's line, branch and user coverage, run by
# dv/sim_verilator.sh; verilator_coverage merges and annotates.
VERILATOR_COVERAGE ?= verilator_coverage

# Formal proofs: SymbiYosys on Yosys with its read_slang front end and the
# ABC engines (pdr, bmc3) that formal/*.sby name, and eqy for the planted
# faults in combinational logic. tools/formal.sh runs up to FORMAL_JOBS proof
# files at once and fails one that runs longer than FORMAL_TIMEOUT seconds.
SBY         ?= sby
EQY         ?= eqy
YOSYS       ?= yosys
YOSYS_ABC   ?= yosys-abc
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 3600
FORMAL      := bash tools/formal.sh

export VERILATOR_COVERAGE SBY EQY YOSYS YOSYS_ABC FORMAL_JOBS FORMAL_TIMEOUT

# Fail unless the coverage or the formal tools are on PATH; print versions.
.PHONY: coverage-tools-check formal-tools-check
coverage-tools-check:
	@for t in $(VERILATOR) $(VERILATOR_COVERAGE); do \
	  command -v $$t >/dev/null || { echo "ERROR: $$t not found on PATH"; exit 1; }; \
	done
	@$(VERILATOR) --version

formal-tools-check:
	@for t in $(SBY) $(EQY) $(YOSYS) $(YOSYS_ABC); do \
	  command -v $$t >/dev/null || { echo "ERROR: $$t not found on PATH"; exit 1; }; \
	done
	@$(YOSYS) -q -p 'help read_slang' >/dev/null 2>&1 \
	  || { echo "ERROR: $(YOSYS) has no read_slang front end"; exit 1; }
	@$(SBY) --version; $(YOSYS) -V
