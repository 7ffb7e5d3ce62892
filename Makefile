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
# (report in build/coverage/). COV_TESTS=... runs only those manifest entries.
coverage: coverage-tools-check
	$(PYTHON) dv/run_coverage.py -j $(JOBS) $(if $(COV_TESTS),--tests "$(COV_TESTS)")

# Formal proofs of the small build, every file at once (work folders and
# logs in build/formal/). Ends with a line 'N passed, N failed'.
FORMAL_PROOFS := $(wildcard formal/*.sby)
formal: formal-tools-check
	@$(FORMAL) build/formal $(FORMAL_PROOFS)

# Equivalence proofs of planted faults that no test can catch, outside CI
EQY ?= eqy
MUTANT_PROOFS := $(wildcard formal/mutants/*.sby formal/mutants/*.eqy)
mutant-proofs:
	@mkdir -p build/formal/mutants; rc=0; \
	if [ -z "$(MUTANT_PROOFS)" ]; then echo "FAIL mutant-proofs: no proof in formal/mutants/"; exit 1; fi; \
	for f in $(MUTANT_PROOFS); do \
	  n=$$(basename $${f%.*}); log=build/formal/mutants/$$n.log; work=build/formal/mutants/$$n/work; \
	  echo "RUN  mutant-proofs $$n"; \
	  if [ $${f##*.} = sby ]; then run="$(SBY) -f -d $$work $$f"; else run="$(EQY) -f -d $$work $$f"; fi; \
	  $(PYTHON) formal/mutants/apply.py $$f > $$log 2>&1 && $$run >> $$log 2>&1; st=$$?; \
	  if [ $$st -eq 0 ] && grep -q 'DONE (PASS' $$log \
	     && ! grep -q 'DONE (\(FAIL\|UNKNOWN\|ERROR\|TIMEOUT\)' $$log; then \
	    echo "PASS mutant-proofs $$n"; \
	  else \
	    echo "FAIL mutant-proofs $$n (see $$log)"; grep -h 'FAIL apply\|summary:\|DONE' $$log; rc=1; \
	  fi; \
	done; \
	exit $$rc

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

# Synthesis of one top at the slow corner, outside CI (reports in build/synth/)
SYNTH_TOP   ?= tk_top
SYNTH_FLIST ?= rtl/tk_top.f
.PHONY: synth
synth:
	@bash tools/synth.sh $(SYNTH_TOP) $(SYNTH_FLIST)

clean:
	@# keeps the Python venv of .ci/run
	if [ -d build ]; then find build -mindepth 1 -maxdepth 1 ! -name venv -exec rm -rf {} +; fi
	find dv rtl tools -name __pycache__ -type d -prune -exec rm -rf {} +
