# Turku-SCL make targets. Run from the repository root; outputs go to build/.
# Tool command lines live in tools/tools.mk.

SHELL  := bash
PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)
JOBS   ?= $(shell nproc)
include tools/tools.mk
export PYTHON

# The block and its shared-unit subsystem, which layout places as a block of its own
DESIGN_TOPS ?= tk_top tk_subsys
COMMON_TOPS := tk_rst_sync tk_ram_1r1w tk_ram_sp
# tk_ram_sp at each size that maps to a macro (soft bits, results, attempts, set cache).
RAM_MACROS  := tk_ram_sp:WIDTH=128,DEPTH=224 tk_ram_sp:WIDTH=256,DEPTH=192 \
               tk_ram_sp:WIDTH=64,DEPTH=192 tk_ram_sp:WIDTH=64,DEPTH=256
FORMAL_TOPS ?= tk_rst_sync tk_ram_1r1w
MACRO_LIBS  := $(addprefix -l ,$(wildcard rtl/macros/*.sv))

.PHONY: all lint elab test tables header-test accuracy timing-study mutants formal mutant-proofs coverage clean
.PHONY: formal-induct
.PHONY: eqcheck eqcheck-routed gls gls-reset
.DEFAULT_GOAL := all
all: lint elab test

lint:
	@rc=0; \
	$(LINT) $(MACRO_LIBS) top rtl/tk_top.f $(COMMON_TOPS) $(RAM_MACROS) $(DESIGN_TOPS) || rc=1; \
	$(LINT) sim rtl/tk_sim.f $(RAM_MACROS) $(DESIGN_TOPS) || rc=1; \
	$(LINT) formal rtl/tk_formal.f $(FORMAL_TOPS) || rc=1; \
	exit $$rc

elab:
	@$(ELAB) rtl/tk_top.f $(COMMON_TOPS) $(RAM_MACROS) $(DESIGN_TOPS)

# K=substring runs only the tests whose name contains it.
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) $(if $(K),-k $(K))

# Fixed-point loss against the floating-point twin, outside CI (minutes)
accuracy:
	$(PYTHON) dv/accuracy.py --blocks 5000

# Decode length of the fast-node walk against the attempt budget
timing-study:
	$(PYTHON) dv/timing_study.py

# One-line RTL faults of the units listed in dv/mutants/enabled.txt
mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS)

# Line and branch coverage on Verilator with the test plan's cover points
# (report in build/coverage/). COV_TESTS=... runs only those manifest entries,
# COV_BUILD_JOBS=N compiles each model on N jobs instead of JOBS.
coverage: coverage-tools-check
	$(PYTHON) dv/run_coverage.py -j $(JOBS) $(if $(COV_BUILD_JOBS),--build-jobs $(COV_BUILD_JOBS)) \
	  $(if $(COV_TESTS),--tests "$(COV_TESTS)")

# Formal proofs of the small build and the equivalence proofs of the planted
# faults that no test can catch, run together (work folders and logs in
# FORMAL_BUILD). Ends with a line 'N passed, N failed'. The three proofs of
# the full frozen-set walk take 20 minutes or more each, so they run only in
# make mutant-proofs. The mutated sources stay in build/formal/mutants/,
# where the proof files read them.
FORMAL_INDUCT := formal/tk_sched_induct.sby
FORMAL_PROOFS := $(filter-out $(FORMAL_INDUCT),$(wildcard formal/*.sby))
MUTANT_PROOFS := $(wildcard formal/mutants/*.sby formal/mutants/*.eqy)
MUTANT_PROOFS_SLOW := $(addprefix formal/mutants/,M14.sby M15.sby M16.sby)
FORMAL_BUILD ?= build/formal
FORMAL_RUN := $(filter-out $(MUTANT_PROOFS_SLOW),$(MUTANT_PROOFS)) $(FORMAL_PROOFS)
# Start the longest files first (tk_ptr holds the longest task, then M34 and
# the scheduler's dispatch), so that none of them starts last and runs alone.
FORMAL_FIRST := formal/tk_ptr.sby formal/tk_gate.sby formal/mutants/M34.eqy formal/tk_sched_conserve.sby
formal: formal-tools-check
	@$(FORMAL) $(FORMAL_BUILD) $(filter $(FORMAL_RUN),$(FORMAL_FIRST)) \
	  $(filter-out $(FORMAL_FIRST),$(FORMAL_RUN))

# Every planted-fault proof alone
mutant-proofs: formal-tools-check
	@$(FORMAL) $(FORMAL_BUILD) $(MUTANT_PROOFS)

# Unbounded attempt at the scheduler's conservation rules by k-induction with
# helper invariants, outside make formal until it closes (build/formal-induct/)
formal-induct: formal-tools-check
	@$(FORMAL) build/formal-induct $(FORMAL_INDUCT)

tables:
	$(PYTHON) rtl/pkg/gen_tables.py

header-test:
	@hs=$$(ls sw/*.h 2>/dev/null); \
	if [ -z "$$hs" ]; then echo "FAIL header-test: no C header in sw/"; exit 1; fi; \
	mkdir -p build/header; \
	for h in $$hs; do \
	  printf '#include "%s"\nint main(void) { return 0; }\n' "$$(basename $$h)" > build/header/t.c; \
	  $(CC) -std=c99 -Wall -Wextra -Werror -pedantic -Isw build/header/t.c -o build/header/t \
	    && echo "PASS header-test $$h" || exit 1; \
	done

# Synthesis of one top at the slow corner, outside CI (reports in
# SYNTH_BUILD/TOP). SYNTH_BUILD, PNR_BUILD, EQCHECK_OUT and GLS_BUILD move the
# folders of synthesis, layout, equivalence and gate-level runs.
SYNTH_TOP   ?= tk_top
SYNTH_FLIST ?= rtl/tk_top.f
SYNTH_BUILD ?= build/synth
PNR_BUILD   ?= build/pnr
GLS_BUILD   ?= build/gls
export SYNTH_BUILD PNR_BUILD GLS_BUILD
.PHONY: synth
synth:
	@bash tools/synth.sh $(SYNTH_TOP) $(SYNTH_FLIST)

# Layout of tk_core and tk_subsys from their synthesis netlists, outside CI
# (runs in PNR_BUILD). PNR_BLOCK=tk_core or tk_subsys picks one. With both
# blocks (the default), tk_top is then timed from the two routed blocks;
# make pnr-top times it alone from the layouts in PNR_BUILD. With
# PNR_TOP_MODELS=1, or as make pnr-top-models, tk_top is timed from a timing
# model of each routed block at each corner (PNR_BUILD/tk_top_models/).
# Synthesis is called without $(MAKE), so that make -n runs nothing: a line
# that names $(MAKE) runs even then, and the layout starts by deleting its
# earlier run.
PNR_BLOCKS := tk_core tk_subsys
PNR_BLOCK  ?= $(PNR_BLOCKS)
# Units that each block's netlist keeps as modules with the ports of the RTL,
# so that the netlist that the layout starts from is proved unit by unit
SUBSYS_UNITS := tk_regs tk_llrbuf tk_rrec tk_fset tk_sched tk_out
CORE_UNITS   := tk_walk tk_llrpe tk_psum tk_sort tk_crc
PNR_KEEP_tk_subsys := $(SUBSYS_UNITS)
PNR_KEEP_tk_core   := $(CORE_UNITS)
# The core holds the clock gates, so its figures must show their checks
PNR_FIGURES_tk_core := --gates
PNR_TOP_MODELS     ?= 0
.PHONY: pnr pnr-top pnr-top-models
pnr:
	@$(if $(strip $(PNR_BLOCK)),,echo "FAIL pnr: PNR_BLOCK names no block"; exit 1;) \
	rc=0; \
	$(foreach b,$(PNR_BLOCK),echo "RUN  pnr $(b)"; \
	  SYNTH_STAGES=1 SYNTH_KEEP="$(PNR_KEEP_$(b))" bash tools/synth.sh $(b) $(SYNTH_FLIST) \
	    && $(PNR) $(b) && $(PYTHON) pnr/figures.py $(b) --work $(PNR_BUILD) $(PNR_FIGURES_$(b)) || rc=1; ) \
	$(if $(filter-out $(PNR_BLOCK),$(PNR_BLOCKS)),,echo "RUN  pnr tk_top"; \
	  PNR_TOP_MODELS=$(PNR_TOP_MODELS) $(PNR_TOP) || rc=1; ) \
	exit $$rc

pnr-top:
	@PNR_TOP_MODELS=$(PNR_TOP_MODELS) $(PNR_TOP)

pnr-top-models:
	@PNR_TOP_MODELS=1 $(PNR_TOP)

# Equivalence of each synthesized netlist with its RTL, outside CI. A top is
# synthesized again with its stages when build/synth/TOP/stages is missing or
# the netlist kept other modules. tk_core and tk_subsys keep their units as
# modules, as make pnr synthesizes them: each unit is proved alone, then the
# block with the units as black boxes. The stages of a block have the block as
# their top, so they cannot guide the proof of a unit. The units in
# EQ_SPLIT_UNITS are therefore proved in two links through a synthesis of
# their own (build/synth/UNIT): the RTL against that netlist with its own
# stages (TOP.UNIT.rtl), then the block's module against that netlist with
# registers paired (TOP.UNIT.net). Each link counts as a pass or a failure.
# A unit in EQ_HINTED_UNITS is proved in one link instead, the block's module
# against the RTL with the stages of the unit's own synthesis as hints
# (TOP.UNIT.hints), for a unit whose two syntheses differ or whose proof
# without hints is slow to answer. tk_walk is hinted because its unguided
# search has run out of time on earlier RTL, and because its reads past the
# end of an array would tie a paired link to both syntheses choosing alike.
EQ_TOPS ?= tk_core $(if $(wildcard rtl/*/tk_subsys.sv),tk_subsys,\
             tk_regs tk_llrbuf tk_rrec tk_fset tk_sched tk_out)
EQ_SPLIT_UNITS ?= tk_llrpe tk_crc
EQ_HINTED_UNITS ?= tk_walk
eqcheck:
	@passed=0; failed=0; \
	count() { if "$$@"; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; }; \
	fresh() { [ -s $(SYNTH_BUILD)/$$1/$$1.v ] && [ -f $(SYNTH_BUILD)/$$1/stages/ladder.txt ] \
	  && [ "$$(cat $(SYNTH_BUILD)/$$1/keep.txt 2>/dev/null)" = "$$2" ]; }; \
	for t in $(EQ_TOPS); do \
	  keep=; case $$t in tk_subsys) keep="$(SUBSYS_UNITS)";; tk_core) keep="$(CORE_UNITS)";; esac; \
	  net=$(SYNTH_BUILD)/$$t/$$t.v; stages=$(SYNTH_BUILD)/$$t/stages; \
	  if ! fresh $$t "$$keep" && ! SYNTH_STAGES=1 SYNTH_KEEP="$$keep" bash tools/synth.sh $$t $(SYNTH_FLIST); then \
	    for u in $$keep $$t; do echo "FAIL eqcheck $$u: not run, no netlist of $$t"; failed=$$((failed + 1)); done; \
	    continue; \
	  fi; \
	  for u in $$keep; do \
	    links=; \
	    case " $(EQ_SPLIT_UNITS) " in *" $$u "*) links="rtl net";; esac; \
	    case " $(EQ_HINTED_UNITS) " in *" $$u "*) links=hints;; esac; \
	    if [ -z "$$links" ]; then count $(EQCHECK) $$t.$$u $$u $$net $$stages $(SYNTH_FLIST); continue; fi; \
	    echo "eqcheck $$t.$$u: proved through the stages of $(SYNTH_BUILD)/$$u ($$links)"; \
	    if ! fresh $$u "" && ! SYNTH_STAGES=1 SYNTH_KEEP= bash tools/synth.sh $$u $(SYNTH_FLIST); then \
	      for link in $$links; do echo "FAIL eqcheck $$t.$$u.$$link: not run, no netlist of $$u"; failed=$$((failed + 1)); done; \
	      continue; \
	    fi; \
	    for link in $$links; do case $$link in \
	      rtl) count $(EQCHECK) $$t.$$u.rtl $$u $(SYNTH_BUILD)/$$u/$$u.v $(SYNTH_BUILD)/$$u/stages $(SYNTH_FLIST);; \
	      net) count env EQCHECK_GOLDEN_NETLIST=$(SYNTH_BUILD)/$$u/$$u.v $(EQCHECK) $$t.$$u.net $$u $$net;; \
	      hints) count $(EQCHECK) $$t.$$u.hints $$u $$net $(SYNTH_BUILD)/$$u/stages $(SYNTH_FLIST);; \
	    esac; done; \
	  done; \
	  count env EQCHECK_BOXES="$$keep" $(EQCHECK) $$t $$t $$net $$stages $(SYNTH_FLIST); \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Equivalence of the routed netlists of make pnr, outside CI. Name one or both,
# e.g. ROUTED_CORE=.../6_final.v. A block whose netlist is not named is listed
# as not run and counted as skipped, a named netlist that is missing fails,
# and naming none fails. ROUTED_AGAINST=synth proves each one against the
# synthesis netlist that the layout started from, in place of the RTL,
# register by register. That is the 1_2_yosys.v beside the routed netlist, or
# build/synth/TOP/TOP.v when the folder has none, and the job says whether it
# is the netlist that make eqcheck proves. Against the RTL, units of tk_subsys
# that the routed netlist holds as modules are proved alone and boxed in the
# proof of the subsystem.
ROUTED_CORE    ?=
ROUTED_SUBSYS  ?=
ROUTED_AGAINST ?= rtl
eqcheck-routed:
	@passed=0; failed=0; skipped=0; \
	for job in tk_core:ROUTED_CORE:$(or $(ROUTED_CORE),none) tk_subsys:ROUTED_SUBSYS:$(or $(ROUTED_SUBSYS),none); do \
	  t=$${job%%:*}; var=$${job#*:}; var=$${var%%:*}; net=$${job#*:*:}; \
	  if [ "$$net" = none ]; then \
	    echo "SKIP eqcheck $${t}_routed: not run, no netlist named in $$var"; \
	    skipped=$$((skipped + 1)); continue; \
	  fi; \
	  hints=; [ -d $(SYNTH_BUILD)/$$t/stages ] && hints=$(SYNTH_BUILD)/$$t/stages; \
	  keep=; [ $$t = tk_subsys ] && [ "$(ROUTED_AGAINST)" != synth ] && for u in $(SUBSYS_UNITS); do \
	    grep -qE "^module $$u\b" $$net 2>/dev/null && keep="$$keep $$u"; done; \
	  for u in $$keep; do \
	    if $(EQCHECK_ROUTED) $${t}_routed.$$u $$u $$net "$$hints" $(SYNTH_FLIST); \
	    then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	  done; \
	  if [ "$(ROUTED_AGAINST)" = synth ]; then \
	    golden=$$(dirname $$net)/1_2_yosys.v; [ -s $$golden ] || golden=$(SYNTH_BUILD)/$$t/$$t.v; \
	    if cmp -s $$golden $(SYNTH_BUILD)/$$t/$$t.v; then \
	      echo "eqcheck $${t}_routed_synth: $$golden is $(SYNTH_BUILD)/$$t/$$t.v, which make eqcheck proves"; \
	    else \
	      echo "eqcheck $${t}_routed_synth: $$golden differs from $(SYNTH_BUILD)/$$t/$$t.v, so make eqcheck does not cover it"; \
	    fi; \
	    EQCHECK_GOLDEN_NETLIST=$$golden $(EQCHECK_ROUTED) $${t}_routed_synth $$t $$net; \
	  else \
	    EQCHECK_BOXES="$$keep" $(EQCHECK_ROUTED) $${t}_routed $$t $$net "$$hints" $(SYNTH_FLIST); \
	  fi && passed=$$((passed + 1)) || failed=$$((failed + 1)); \
	done; \
	if [ $$((passed + failed)) -eq 0 ]; then \
	  echo "FAIL eqcheck-routed: no routed netlist named (ROUTED_CORE, ROUTED_SUBSYS)"; failed=1; \
	fi; \
	echo "$$passed passed, $$failed failed, $$skipped skipped"; [ $$failed -eq 0 ]

# Every clock gate of tk_core forced open against every gate working, outside
# CI. Each unit that holds gates is proved first with its own gates forced
# open by GATE_TEST_UNIT (its gated clock inputs driven from clk), then the
# whole core with GATE_TEST_PORT: the netlist with the input tied to 1 is
# proved against the same netlist with it tied to 0, from reset. GATES_NETLIST
# names another netlist of tk_core, such as a routed one. The netlist that
# make pnr starts from is synthesized when missing.
GATE_TEST_PORT ?= regs_core_gate_test
GATE_TEST_UNIT ?= core_gate_test
GATES_NETLIST  ?=
.PHONY: eqcheck-gates
eqcheck-gates:
	@passed=0; failed=0; \
	count() { if "$$@"; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; }; \
	net=$(or $(GATES_NETLIST),$(SYNTH_BUILD)/tk_core/tk_core.v); \
	if [ -z "$(GATES_NETLIST)" ] && { [ ! -s $$net ] || [ "$$(cat $(SYNTH_BUILD)/tk_core/keep.txt 2>/dev/null)" != "$(CORE_UNITS)" ]; }; then \
	  SYNTH_STAGES=1 SYNTH_KEEP="$(CORE_UNITS)" bash tools/synth.sh tk_core $(SYNTH_FLIST) \
	    || { echo "FAIL eqcheck tk_core.gates: not run, no netlist of tk_core"; echo "0 passed, 1 failed"; exit 1; }; \
	fi; \
	for u in $(CORE_UNITS); do \
	  gates=$$(awk -v u=$$u '$$1 == "module" { name = $$2; sub(/[(;].*$$/, "", name); inside = (name == u) } \
	    inside && $$1 ~ /^ICG/ { n++ } END { print n + 0 }' $$net); \
	  if [ "$$gates" = 0 ]; then echo "eqcheck tk_core.$$u.gates: $$u holds no gate of its own, not a module of $$net or flattened"; continue; fi; \
	  count env EQCHECK_GATE_TEST=$(GATE_TEST_UNIT) EQCHECK_IGNORED="$(EQCHECK_ROUTED_IGNORED)" $(EQCHECK) tk_core.$$u.gates $$u $$net; \
	done; \
	count env EQCHECK_GATE_TEST=$(GATE_TEST_PORT) EQCHECK_IGNORED="$(EQCHECK_ROUTED_IGNORED)" $(EQCHECK) tk_core.gates tk_core $$net; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Gate-level simulation of the synthesized tk_top, outside CI: a short search
# against the model, and the outputs and clock gates from an unknown state
# through reset.
GLS_NETLIST ?= $(SYNTH_BUILD)/tk_top/tk_top.v
gls:
	@[ -s $(GLS_NETLIST) ] || bash tools/synth.sh tk_top
	@$(GLS) search tk_top $(GLS_NETLIST) gls_top

gls-reset:
	@[ -s $(GLS_NETLIST) ] || bash tools/synth.sh tk_top
	@$(GLS) reset tk_top $(GLS_NETLIST) gls_reset

# Power of the routed tk_core at WC, idle and decoding at L = 2 and L = 8,
# each with the gates working and forced open, from the switching of RTL
# simulations; outside CI (runs in POWER_BUILD). Fails when a run leaves no
# activity or the activity reaches too few flip-flops of the netlist.
POWER_BUILD ?= build/power
.PHONY: power
power:
	@POWER_BUILD=$(POWER_BUILD) bash tools/power.sh

clean:
	@# keeps the Python venv of .ci/run
	if [ -d build ]; then find build -mindepth 1 -maxdepth 1 ! -name venv -exec rm -rf {} +; fi
	find dv rtl tools -name __pycache__ -type d -prune -exec rm -rf {} +
