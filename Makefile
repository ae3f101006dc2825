# Kamsack-LDPC build and test

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
export PYTHONPATH := $(CURDIR)/dv/model:$(PYTHONPATH)

# Cache Verilator's C++ compiles when ccache is installed; mutant builds of a copy reuse the objects of the test step
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Size job counts from the cores of the machine. Make runs one job per core, and each Verilator build compiles
# with a quarter of the cores, because many builds run at once in make test.
NPROC := $(shell nproc 2>/dev/null || echo 2)
VERILATOR_JOBS ?= $(shell echo $$(( ($(NPROC) + 3) / 4 )))

# Compile the unit testbenches whose runs take seconds without optimization, as their mutant rows do, so that
# the mutant builds of a copy take the objects of the test step from ccache
UNIT_OPT ?= -MAKEFLAGS OPT_FAST=-O0

RTL_F := rtl/nbl.f
TOP ?= nbl_top

# Waivers: SYNCASYNCNET because assertions use the reset in disable iff
LINT_WAIVE := -Wno-SYNCASYNCNET

TESTS :=

.PHONY: all ci lint test elab mutants accuracy cases test_model clean
all: lint test elab

CI_STEPS ?= test coverage mutants
CI_BACKGROUND ?= formal lint elab
CI_JOBS ?= -j$(NPROC)

# Run every CI step and report each, fail if any step failed. The proofs, lint and elaboration run alongside the
# others, because they are mostly single-threaded and nothing else waits for them.
ci:
	@mkdir -p $(BUILD); start=$$(date +%s); \
	echo "ci: $(NPROC) cores, make $(CI_JOBS)"; \
	for step in $(CI_BACKGROUND); do \
	  echo "ci: step $$step started alongside the others, log in $(BUILD)/ci_$$step.log"; \
	  rm -f $(BUILD)/ci_$$step.status; \
	  ( $(MAKE) --no-print-directory $(CI_JOBS) $$step > $(BUILD)/ci_$$step.log 2>&1; \
	    echo $$? > $(BUILD)/ci_$$step.status ) & \
	done; \
	passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  echo "ci: step $$step"; step_start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $(CI_JOBS) $$step; then passed=$$((passed + 1)); \
	  else echo "ci: step $$step FAILED"; failed=$$((failed + 1)); fi; \
	  echo "ci: step $$step ended after $$(( $$(date +%s) - step_start )) s"; \
	done; \
	wait; \
	echo "ci: steps alongside ended after $$(( $$(date +%s) - start )) s"; \
	for step in $(CI_BACKGROUND); do \
	  echo "ci: step $$step"; \
	  cat $(BUILD)/ci_$$step.log; \
	  if [ "$$(cat $(BUILD)/ci_$$step.status 2>/dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	  else echo "ci: step $$step FAILED"; failed=$$((failed + 1)); fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed in $$(( $$(date +%s) - start )) s"; \
	test $$failed -eq 0

include $(sort $(wildcard dv/mk/*.mk))

# The top elaborates every unit, so elaboration reads it alone
LINT_TOPS += nbl_top
ELAB_TOPS := nbl_top

# Units whose own tests pass, so their mutants run in CI
MUTANT_UNITS ?= cnu vnu app dma core stage host

# Verilation is mostly single-threaded, so one mutant build runs on each core
MUTANT_JOBS ?= $(NPROC)

# Tests of the reference model itself
TESTS += test_model
test_model:
	@echo "test_model: pytest dv/model/tests"
	@$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests


# Supported builds other than the default, as LANES-NM-GF_PMAX or LANES-NM-GF_PMAX-SLOTS-SLOT_ENTRIES-PIPES,
# linted through a wrapper of the top
LINT_BUILDS := 4-16-5 2-8-6 8-12-5 8-16-6-2-48 8-16-6-4-96-2 4-12-5-4-96-2 8-24-8 4-24-8
LINT_WRAPPER := dv/lint/nbl_lint_build.sv

LINT_VL := $(LINT_TOPS:%=lint_verilator_%)
LINT_SLANG := $(LINT_TOPS:%=lint_slang_%)
LINT_BUILD_RUNS := $(LINT_BUILDS:%=lint_build_%)
.PHONY: $(LINT_VL) $(LINT_SLANG) $(LINT_BUILD_RUNS) lint_format

# Verible format of every SystemVerilog file, with the project's flags in one file
FORMAT_FLAGS := dv/lint/verible.flags
FORMAT_FILES = $(sort $(shell find rtl dv formal syn -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \)))

# Lint every top and build with both tools, in parallel under make -j
lint: $(LINT_VL) $(LINT_SLANG) $(LINT_BUILD_RUNS) lint_format
	@echo "lint: $(words $(LINT_TOPS)) tops and $(words $(LINT_BUILDS)) other builds clean under Verilator -Wall and slang, $(words $(FORMAT_FILES)) files in Verible format"

# Fail on any difference, and on any output, because --verify exits 0 on a file that does not parse
lint_format:
	@command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@[ -f $(FORMAT_FLAGS) ] || { echo "lint: no flag file $(FORMAT_FLAGS)"; exit 1; }
	@echo "lint: verible-verilog-format --verify on $(words $(FORMAT_FILES)) files"
	@failed=0; for file in $(FORMAT_FILES); do \
	  if ! out=$$(verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$file 2>&1) || [ -n "$$out" ]; then \
	    echo "lint: $$file differs from its Verible format or does not parse"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "lint: $$failed files differ from their Verible format"; exit 1; }

$(LINT_BUILD_RUNS): lint_build_%:
	@echo "lint: build $*"
	@set -- $$(echo $* | tr - ' '); envelope=$$(( $$3 > 6 ? $$3 : 6 )); \
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) +define+NBL_GF_PMAX=$$envelope -Irtl -f $(RTL_F) $(LINT_WRAPPER) \
	  --top-module nbl_lint_build -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -GSLOTS=$${4:-4} -GENTRIES=$${5:-96} \
	  -GPIPES=$${6:-1} && \
	slang -q -Irtl -D NBL_GF_PMAX=$$envelope -f $(RTL_F) $(LINT_WRAPPER) --top nbl_lint_build -G LANES=$$1 \
	  -G NM=$$2 -G PMAX=$$3 -G SLOTS=$${4:-4} -G ENTRIES=$${5:-96} -G PIPES=$${6:-1}

$(LINT_VL): lint_verilator_%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -Irtl -f $(RTL_F) --top-module $*

$(LINT_SLANG): lint_slang_%:
	@echo "lint: slang $*"
	@slang -q -Irtl -f $(RTL_F) --top $*

# Start the builds of the top-level suites first, because they are the longest jobs of the step
TESTS_FIRST := test_top2_ci test_top test_top256_ci
test: $(filter $(TESTS_FIRST),$(TESTS)) $(filter-out $(TESTS_FIRST),$(TESTS))
	@echo "test: $(words $(TESTS)) test targets ran: $(TESTS)"

# Tests that CI leaves out to keep within its time, each in a folder of its own: make test_long runs them all and
# make test_full runs them after make test
TESTS_LONG := test_core_long test_stage_long test_units_long test_top2_long test_top256_long
.PHONY: test_long test_full test_stage_long test_units_long $(TESTS_LONG)
test_long: $(TESTS_LONG)
	@echo "test_long: $(words $(TESTS_LONG)) test targets ran: $(TESTS_LONG)"

test_full: test
	@$(MAKE) --no-print-directory test_long

# Staging builds whose logic the top-level tests of CI also run: the default build with its long cases, and
# GF_PMAX 8 with the long cases at 8-24-8
STAGE_LONG_CONFIGS := 8-16-6 8-24-8 4-24-8
test_stage_long:
	@echo "test_stage_long: builds $(STAGE_LONG_CONFIGS)"
	@$(MAKE) --no-print-directory test_stage STAGE_BUILD=$(BUILD)/stage_long STAGE_CONFIGS="$(STAGE_LONG_CONFIGS)" \
	  STAGE_LIST_8-24-8=list8

# Unit builds of the GF(256) build at half the lanes
test_units_long:
	@echo "test_units_long: test_app at $(APP_LONG_CONFIGS), test_vnu at $(VNU_LONG_CONFIGS)"
	@$(MAKE) --no-print-directory test_app APP_BUILD=$(BUILD)/app_long APP_CONFIGS="$(APP_LONG_CONFIGS)"
	@$(MAKE) --no-print-directory test_vnu VNU_BUILD=$(BUILD)/vnu_long VNU_CONFIGS="$(VNU_LONG_CONFIGS)" RSEL_CONFIGS=

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang on $(ELAB_TOPS)"
	@set -e; for top in $(ELAB_TOPS); do \
	  echo "  yosys $$top"; \
	  TOP=$$top RTL_F=$(RTL_F) TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl; \
	done
	@echo "  yosys nbl_top with two decode pipelines"
	@TOP=nbl_lint_build RTL_F=$(RTL_F) ELAB_EXTRA="$(LINT_WRAPPER) -G PIPES=2" TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/elab/nbl_top_pipes_2.log -c syn/elab.tcl
	@echo "  yosys nbl_top of the GF(256) build"
	@TOP=nbl_lint_build RTL_F=$(RTL_F) ELAB_EXTRA="$(LINT_WRAPPER) -D NBL_GF_PMAX=8 -G NM=24 -G PMAX=8" TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/elab/nbl_top_gf256.log -c syn/elab.tcl
	@echo "  yosys nbl_top with two decode pipelines at GF_PMAX 8, which the configuration check must refuse"
	@if TOP=nbl_lint_build RTL_F=$(RTL_F) ELAB_EXTRA="$(LINT_WRAPPER) -D NBL_GF_PMAX=8 -G NM=24 -G PMAX=8 -G PIPES=2" \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/nbl_top_gf256_pipes_2.log -c syn/elab.tcl > /dev/null 2>&1; then \
	  echo "elab: two pipelines at GF_PMAX 8 elaborated, the configuration check did not refuse them"; exit 1; \
	fi; \
	grep -q "two decode pipelines are not offered" $(BUILD)/elab/nbl_top_gf256_pipes_2.log \
	  || { echo "elab: two pipelines at GF_PMAX 8 failed without the refusal of the configuration check"; exit 1; }; \
	echo "  refused as expected"
	@echo "elab: done"

mutants:
	@echo "mutants: units $(MUTANT_UNITS)"
	@MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

cases:
	$(PYTHON) -m nblmodel cases --out dv/tests/cases

# Fixed point against floating point, outside CI
ACC_CODE ?= g64_r56
ACC_CYCLIC = $(filter eg% cy%,$(ACC_CODE))
ACC_EBN0_eg63 = 4.125 4.25 4.375 4.5
ACC_EBN0_eg255 = 4.5 4.625 4.75
ACC_EBN0 ?= $(or $(ACC_EBN0_$(ACC_CODE)),3.625 3.75 3.875 4.0)
ACC_FRAMES ?= 5000
ACC_MODELS ?= $(if $(ACC_CYCLIC),mlgd mlgd_full,float fixed)
ACC_NM ?= $(if $(filter g128_% g256_%,$(ACC_CODE)),24,16)
ACC_PROCESSES ?= $(shell nproc)
ACC_OPTIONS ?=
accuracy:
	@echo "accuracy: code $(ACC_CODE), Eb/N0 $(ACC_EBN0) dB, $(ACC_FRAMES) frames per point, models $(ACC_MODELS)$(if $(ACC_CYCLIC),,, NM $(ACC_NM))"
	@start=$$(date +%s); \
	$(PYTHON) -m nblmodel accuracy --code $(ACC_CODE) --ebn0 $(ACC_EBN0) --frames $(ACC_FRAMES) \
	  --models $(ACC_MODELS) --nm $(ACC_NM) --processes $(ACC_PROCESSES) $(ACC_OPTIONS) || exit 1; \
	echo "accuracy: code $(ACC_CODE), Eb/N0 $(ACC_EBN0) dB, $(ACC_FRAMES) frames per point, wall time $$(( $$(date +%s) - start )) s"

clean:
	rm -rf $(BUILD)
