# Murree-DPU build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-print-directory

FILELIST := rtl/mdp_top.f
WAIVERS := rtl/mdp_lint.vlt

# Tops checked by lint and elab
LINT_TOPS ?= mdp_top mdp_ram_1r1w mdp_scale
ELAB_TOPS ?= $(LINT_TOPS)

# RAM wrappers as synthesis maps them
ASAP7_LINT := -DMDP_ASAP7 syn/mdp_ram_macro_pkg.sv syn/mdp_ram_macro_1p.sv \
  syn/mdp_ram_macro_1r1w.sv build/lint/macro_models.sv

# Runner options: JOBS parallel tests, TESTS name filter
JOBS ?=
TESTS ?=
RUNNER_ARGS := $(if $(JOBS),-j $(JOBS)) $(TESTS)

.PHONY: all lint elab formal harness test ci coverage model mutants probes synth pnr gls clean

all: ci

# Verilator and slang on every top
lint:
	@status=0; \
	for top in $(LINT_TOPS); do \
	  echo "lint: $$top"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $(FILELIST) --top-module $$top || status=1; \
	  slang -q -Werror -f $(FILELIST) --top $$top || status=1; \
	done; \
	mkdir -p build/lint; \
	python3 syn/macro_models.py build/lint/macro_models.sv >/dev/null || status=1; \
	for top in $(LINT_TOPS); do \
	  echo "lint: $$top with the ASAP7 macros"; \
	  verilator --lint-only -Wall $(WAIVERS) $(ASAP7_LINT) -f $(FILELIST) --top-module $$top || status=1; \
	  slang -q -Werror $(ASAP7_LINT) -f $(FILELIST) --top $$top || status=1; \
	done; \
	echo "lint: mdp_ram_1r1w of 300x100 with the ASAP7 macros"; \
	verilator --lint-only -Wall $(WAIVERS) $(ASAP7_LINT) -f $(FILELIST) --top-module mdp_ram_1r1w \
	  -GWORDS=300 -GWIDTH=100 || status=1; \
	slang -q -Werror $(ASAP7_LINT) -f $(FILELIST) --top mdp_ram_1r1w -G WORDS=300 -G WIDTH=100 || status=1; \
	exit $$status

# Yosys elaboration on every top
elab:
	@status=0; \
	for top in $(ELAB_TOPS); do \
	  dv/scripts/elab.sh $$top || status=1; \
	  ELAB_ASAP7=1 dv/scripts/elab.sh $$top || status=1; \
	done; \
	exit $$status

# SymbiYosys proofs of dv/formal, or only PROOF
PROOF ?=

formal:
	@python3 dv/formal/run.py $(PROOF)

# Build the top-level testbench once, on every core, before the tests share it
harness:
	@HARNESS_JOBS=$(or $(JOBS),$(shell nproc)) dv/tests/top/run.sh --build-only

# Tests of the list, with the top-level testbench built as the first job
test:
	@python3 dv/scripts/run_tests.py $(RUNNER_ARGS)

# Every test of CI runs on coverage builds, so the figures come without a second run
ci:
	@rm -rf build/coverage
	@MDP_COVERAGE=1 $(MAKE) test
	@$(MAKE) coverage

# Line, branch and cover-point figures of the last run with MDP_COVERAGE=1
coverage:
	@python3 dv/coverage/report.py $(if $(HOLES),--holes)

# Murphi models, outside CI
model:
	@if [ -f dv/murphi/Makefile ]; then \
	  $(MAKE) -C dv/murphi; \
	else \
	  echo "model: dv/murphi/Makefile not found"; \
	  exit 1; \
	fi

mutants:
	@python3 dv/mutants/run.py $(if $(JOBS),-j $(JOBS))
	@python3 dv/mutants/proofs/prove.py $(if $(JOBS),-j $(JOBS))

# Deliberate test bugs, each of which a named check must report; outside CI
# except for the unit-level ones, since every top-level probe builds its own
# top-level testbench
probes:
	@python3 dv/mutants/run.py --table dv/mutants/probes.tsv --message -j 1

# Synthesis and slow-corner timing on ASAP7, outside CI
# TOP names the module to build (the whole design by default).
TOP ?= mdp_top

synth:
	@syn/synth.sh $(TOP)

# Layouts of the plan syn/pnr_plan.txt on ASAP7, or of one unit when TOP is
# given; outside CI
pnr:
	@syn/pnr.sh $(if $(filter command line environment,$(origin TOP)),$(TOP))

# Unit tests on the synthesized netlist (mdp_vp), outside CI
gls:
	@dv/gls/run.sh $(if $(filter command line,$(origin TOP)),$(TOP),mdp_vp)

clean:
	rm -rf build/lint build/elab build/unit build/logs build/mutants build/eqy build/xprop build/formal build/coverage build/coverage_report
