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

.PHONY: all lint test elab sim accuracy model cases clean
all: lint test elab

include $(sort $(wildcard dv/mk/*.mk))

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

cases:
	$(PYTHON) -m nblmodel cases --out dv/tests/cases

accuracy:
	$(PYTHON) -m nblmodel accuracy

clean:
	rm -rf $(BUILD)
