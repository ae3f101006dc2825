# Kamsack-LDPC build and test

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
export PYTHONPATH := $(CURDIR)/dv/model:$(PYTHONPATH)

RTL_F := rtl/nbl.f
TOP ?= nbl_top

# Waivers: SYNCASYNCNET because assertions use the reset in disable iff
LINT_WAIVE := -Wno-SYNCASYNCNET

TESTS :=

.PHONY: all ci lint test elab mutants accuracy cases test_model clean
all: lint test elab

CI_STEPS ?= lint test elab mutants
CI_JOBS ?= -j4

# Run every CI step, report each, fail if any failed
ci:
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  echo "ci: step $$step"; \
	  if $(MAKE) --no-print-directory $(CI_JOBS) $$step; then passed=$$((passed + 1)); \
	  else echo "ci: step $$step FAILED"; failed=$$((failed + 1)); fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

include $(sort $(wildcard dv/mk/*.mk))

# The top elaborates every unit, so elaboration reads it alone
LINT_TOPS += nbl_top
ELAB_TOPS := nbl_top

# Units whose own tests pass, so their mutants run in CI
MUTANT_UNITS ?= cnu vnu app dma core stage host

# Tests of the reference model itself
TESTS += test_model
test_model:
	@echo "test_model: pytest dv/model/tests"
	@$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests


lint:
	@echo "lint: verilator -Wall on $(LINT_TOPS)"
	@set -e; for top in $(LINT_TOPS); do \
	  echo "  verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -Irtl -f $(RTL_F) --top-module $$top; \
	done
	@echo "lint: slang on $(LINT_TOPS)"
	@set -e; for top in $(LINT_TOPS); do \
	  echo "  slang $$top"; \
	  slang -q -Irtl -f $(RTL_F) --top $$top; \
	done
	@echo "lint: done"

test: $(TESTS)
	@echo "test: $(words $(TESTS)) test targets ran: $(TESTS)"

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang on $(ELAB_TOPS)"
	@set -e; for top in $(ELAB_TOPS); do \
	  echo "  yosys $$top"; \
	  TOP=$$top RTL_F=$(RTL_F) TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl; \
	done
	@echo "elab: done"

mutants:
	@echo "mutants: units $(MUTANT_UNITS)"
	@dv/mutants/run.sh $(MUTANT_UNITS)

cases:
	$(PYTHON) -m nblmodel cases --out dv/tests/cases

# Fixed point against floating point on the default code, outside CI
ACC_EBN0 ?= 3.625 3.75 3.875 4.0
ACC_FRAMES ?= 5000
ACC_MODELS ?= float fixed
accuracy:
	$(PYTHON) -m nblmodel accuracy --ebn0 $(ACC_EBN0) --frames $(ACC_FRAMES) --models $(ACC_MODELS)

clean:
	rm -rf $(BUILD)
