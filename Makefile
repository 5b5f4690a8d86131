# Murree-DPU build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-print-directory

FILELIST := rtl/mdp_top.f
WAIVERS := rtl/mdp_lint.vlt

# Tops checked by lint and elab
LINT_TOPS ?= mdp_top mdp_ram_1r1w mdp_scale
ELAB_TOPS ?= $(LINT_TOPS)

# Runner options: JOBS parallel tests, TESTS name filter
JOBS ?=
TESTS ?=
RUNNER_ARGS := $(if $(JOBS),-j $(JOBS)) $(TESTS)

.PHONY: all lint elab test ci model mutants clean

all: ci

# Verilator and slang on every top
lint:
	@status=0; \
	for top in $(LINT_TOPS); do \
	  echo "lint: $$top"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $(FILELIST) --top-module $$top || status=1; \
	  slang -q -Werror -f $(FILELIST) --top $$top || status=1; \
	done; \
	exit $$status

# Yosys elaboration on every top
elab:
	@status=0; \
	for top in $(ELAB_TOPS); do \
	  dv/scripts/elab.sh $$top || status=1; \
	done; \
	exit $$status

test:
	@python3 dv/scripts/run_tests.py $(RUNNER_ARGS)

ci: test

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
	@python3 dv/mutants/proofs/prove.py $$(awk -F'\t' '$$8 ~ /^equivalent:/ {print $$1}' dv/mutants/mutants.tsv)

clean:
	rm -rf build/lint build/elab build/unit build/logs build/mutants
