# Decode core: lint, elaboration and core test

TESTS += test_core
LINT_TOPS += nbl_core
ELAB_TOPS += nbl_core

CORE_BUILD := $(BUILD)/core
CORE_CASES_IN := dv/tests/cases
CORE_TB := dv/tb/core/tb_core.sv
CORE_THREADS ?= 1

# Compile every generated file alone, whatever the job count, so a mutant build of a copy recompiles only the
# files its fault changes and takes the rest from ccache. Compile the initial code without optimization, because
# it runs once and takes as long to compile at -O1 as the model itself. Split functions at 1,000 statements, because
# the compiler spends most of the build on the largest ones.
CORE_VFLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) --output-groups 0 --output-split-cfuncs 1000 \
	--threads $(CORE_THREADS) -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
	-MAKEFLAGS OPT_GLOBAL=-O1
CORE_PARALLEL ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))

# STOP_FIRST=1 ends a case at its first failed check and starts no further case
STOP_FIRST ?= 0
CORE_PLUSARGS := $(if $(filter 1,$(STOP_FIRST)),+stop_first=1)

# Builds as LANES-NM-GF_PMAX, each with the cases it replays as case:jobs (0 for all jobs). A build with
# GF_PMAX above 6 is compiled with that field envelope. The gate-level checks of the GF(256) build run on a reduced
# block at 2-24-8, so that build is one of these.
CORE_CONFIGS := 4-16-5 2-8-6 8-12-5 2-24-8
CORE_CASES_8-16-6 := core_g16_z8_r1:0 core_g64_z8_r1:0 core_g32_z8_r2:0 core_g64_z8_r2:0 core_g16_z15:0 \
	core_g32_z31:0 core_g64_z21:0 core_g32_r8:0 core_g16_c32:2 punct_g64_z21:0 short_g32_z31:0 \
	tie_g64_z21:0 tie_g16_z8_r1:0 tie_g32_z8_r2:0 et1_g64_z21:3 et1_g64_z8_r1:0 mixed_g64_z21:0 \
	et_g64_r56:0 et_g32_z31:0 et_g16_z15:0 et_g64_z21:0 et_g32_r8:0 et_g64_z8_r2:0 \
	punct_g64_r56:1 et1_g64_r56:1 awgn_g64_r56_3p5:2 deg1_last:0 deg1_first:0 deg1_only:0
CORE_CASES_4-16-5 := core_g32_z31:0 core_g16_z15:0 core_g32_z8_r2:0 short_g32_z31:0 tie_g32_z8_r2:0 \
	et_g32_z31:0
CORE_CASES_2-8-6 := nm8_g64_z21:0 nm8_g16_z15:0 nm8_deg1_last:0 nm8_deg1_first:0 nm8_deg1_only:0
CORE_CASES_8-12-5 := nm12_g32_z31:0
CORE_CASES_8-24-8 := nm24_g256_z8_r1:0 nm24_g256_z21:0 nm24_g128_z21:0 nm24p_g256_z21:0 nm24_g64_z21:0 \
	nm24_g32_z31:0 nm24_g16_z15:0 nm24_g256_r56:0 nm24_g64_r56:0
CORE_CASES_2-24-8 := nm24_g256_z8_r1:0
CORE_CASES_4-24-8 := nm24_g256_z21:0 nm24_g128_z21:0 nm24_g16_z15:0 nm24_g256_r56:0

# Builds and cases that only make test_core_long runs, because CI on 2 cores must stay within its time: whole
# builds, and for a build of CORE_CONFIGS the cases of CORE_LONG_CASES_<build>. The reason for each is given in the
# continuous integration section of the verification chapter.
CORE_LONG_CONFIGS := 8-16-6 8-24-8 4-24-8

# Builds whose failures are listed as known issues and do not fail test_core, each with its reason in the
# known issues of the README
CORE_KNOWN ?=

# Special runs: cycle measurement on the default code at each NM, reset in mid-decode with max_iter 0
CORE_THROUGHPUT_CASES := awgn_g64_r56_3p5 nm24_g256_r56 nm24_g64_r56
CORE_RESET_CASE := core_g64_z21

# Cases that decode on one slot only (+alternate=0). A table of one entry gives the walk one read a layer, too few
# for the derivation of a second commit to be sure of meeting it on the code port.
CORE_ONE_SLOT_CASES := deg1_only nm8_deg1_only

# Frames with early termination that converge, made by the model at test time as code:Eb/N0
CORE_FRAMES := g64_r56:6 g32_z31:6 g16_z15:6 g64_z21:8 g32_r8:8 g64_z8_r2:8

# Frames of the NM 24 build, made by the model at test time as case:code:Eb/N0:frames:et:punct_cols
CORE_FRAMES_NM24 := nm24_g256_z8_r1:g256_z8_r1:4:3:1:0 nm24_g256_z21:g256_z21:4:3:1:0 \
	nm24_g128_z21:g128_z21:4:3:1:0 nm24p_g256_z21:g256_z21:6:2:1:1 nm24_g64_z21:g64_z21:4:3:1:0 \
	nm24_g32_z31:g32_z31:4:3:1:0 nm24_g16_z15:g16_z15:4:3:1:0 nm24_g256_r56:g256_r56:3.5:1:0:0 \
	nm24_g64_r56:g64_r56:3.5:1:0:0

CORE_ALL_CASES := $(sort $(foreach cfg,$(CORE_CONFIGS),$(foreach spec,$(CORE_CASES_$(cfg)),$(firstword $(subst :, ,$(spec))))))
CORE_RUNS := $(CORE_CONFIGS:%=test_core_%)

# Make only the frames of cases that run and have no committed folder, which the case step would take instead
core_case_of = $(firstword $(subst :, ,$(1)))
core_frames_needed = $(and $(filter $(1),$(CORE_ALL_CASES)),$(if $(wildcard $(CORE_CASES_IN)/$(1)),,$(1)))
CORE_FRAMES_RUN := $(foreach spec,$(CORE_FRAMES),$(if $(call core_frames_needed,et_$(call core_case_of,$(spec))),$(spec)))
CORE_FRAMES_NM24_RUN := $(foreach spec,$(CORE_FRAMES_NM24),$(if $(call core_frames_needed,$(call core_case_of,$(spec))),$(spec)))

# Builds of make test_core_long, with their case lists
CORE_LONG_RUN_CONFIGS := $(strip $(CORE_LONG_CONFIGS) $(foreach cfg,$(CORE_CONFIGS),$(if $(CORE_LONG_CASES_$(cfg)),$(cfg))))
CORE_LONG_CASE_SETTINGS := $(foreach cfg,$(filter-out $(CORE_LONG_CONFIGS),$(CORE_LONG_RUN_CONFIGS)),\
	CORE_CASES_$(cfg)="$(CORE_LONG_CASES_$(cfg))")

.PHONY: test_core test_core_cases test_core_long $(CORE_RUNS)

# Complete every case with the model's channel vectors, iteration decisions and edge orders
test_core_cases:
	@mkdir -p $(CORE_BUILD)/cases $(CORE_BUILD)/frames
	@set -e; for spec in $(CORE_FRAMES_RUN); do \
	  code=$${spec%%:*}; ebn0=$${spec##*:}; \
	  $(PYTHON) -m nblmodel frames --code $$code --ebn0 $$ebn0 --frames 4 --seed 5 --et 1 \
	    --out $(CORE_BUILD)/frames/et_$$code > $(CORE_BUILD)/frames/et_$$code.log 2>&1 \
	    || { cat $(CORE_BUILD)/frames/et_$$code.log; exit 1; }; \
	  echo "test_core: frames et_$$code made at $$ebn0 dB"; \
	done
	@set -e; for spec in $(CORE_FRAMES_NM24_RUN); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  $(PYTHON) -m nblmodel frames --code $$2 --ebn0 $$3 --frames $$4 --seed 5 --et $$5 --punct $$6 --nm 24 \
	    --out $(CORE_BUILD)/frames/$$1 > $(CORE_BUILD)/frames/$$1.log 2>&1 \
	    || { cat $(CORE_BUILD)/frames/$$1.log; exit 1; }; \
	  echo "test_core: frames $$1 made on $$2 at $$3 dB, NM 24"; \
	done
	@set -e; for case in $(CORE_ALL_CASES); do \
	  source=$(CORE_CASES_IN)/$$case; [ -d $$source ] || source=$(CORE_BUILD)/frames/$$case; \
	  $(PYTHON) dv/tb/core/core_case.py $$source $(CORE_BUILD)/cases/$$case \
	    > $(CORE_BUILD)/cases/$$case.log 2>&1 \
	    || { cat $(CORE_BUILD)/cases/$$case.log; exit 1; }; \
	  echo "test_core: case $$case prepared"; \
	done

# Build one configuration and replay its cases
$(CORE_RUNS): test_core_%: test_core_cases
	@mkdir -p $(CORE_BUILD)
	@cfg=$*; set -- $$(echo $$cfg | tr - ' '); envelope=$$(( $$3 > 6 ? $$3 : 6 )); \
	rm -f $(CORE_BUILD)/$$cfg.log $(CORE_BUILD)/$$cfg.*.log; \
	echo "test_core: LANES=$$1 NM=$$2 GF_PMAX=$$3 build"; \
	if ! $(VERILATOR) $(CORE_VFLAGS) +define+NBL_GF_PMAX=$$envelope -Irtl -f $(RTL_F) $(CORE_TB) --top-module tb_core \
	  -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -Mdir $(CORE_BUILD)/obj_$$cfg -o tb_core \
	  > $(CORE_BUILD)/$$cfg.build.log 2>&1; then \
	  echo "[$$cfg] build failed, see $(CORE_BUILD)/$$cfg.build.log"; \
	  echo "[$$cfg] 0 passed, 1 failed (build)" > $(CORE_BUILD)/$$cfg.log; \
	  exit 0; \
	fi; \
	echo "test_core: LANES=$$1 NM=$$2 GF_PMAX=$$3 running $(words $(CORE_CASES_$*)) cases"; \
	for spec in $(CORE_CASES_$*); do echo $$spec; done | \
	xargs -P $(CORE_PARALLEL) -I{} sh -c ' \
	  spec={}; case=$${spec%%:*}; jobs=$${spec##*:}; extra=""; \
	  [ "$$jobs" != 0 ] && extra="+jobs=$$jobs"; \
	  case " $(CORE_THROUGHPUT_CASES) " in *" $$case "*) extra="$$extra +throughput=1";; esac; \
	  [ "$$case" = "$(CORE_RESET_CASE)" ] && extra="$$extra +reset_after=300 +zero_iter=1"; \
	  case " $(CORE_ONE_SLOT_CASES) " in *" $$case "*) extra="$$extra +alternate=0";; esac; \
	  log=$(CORE_BUILD)/$(*).$$case.log; \
	  $(CORE_BUILD)/obj_$(*)/tb_core +case=$(CORE_BUILD)/cases/$$case +name=$$case $(CORE_PLUSARGS) $$extra 2>&1 \
	    | sed -u "s/^/[$(*)] /" > $$log; \
	  line=$$(grep -E "^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	  [ -n "$$line" ] || line="[$(*)] 0 passed, 1 failed"; \
	  grep -E "FAIL|Error|throughput|depths" $$log | head -n 8; \
	  echo "$$line ($$case)"; \
	  case "$$line" in *" 0 failed") ;; *) [ "$(STOP_FIRST)" != 1 ] || exit 255 ;; esac' \
	  | tee $(CORE_BUILD)/$$cfg.log

# Sum the results of every configuration, the known issues apart
test_core: $(CORE_RUNS)
	@passed=0; failed=0; known=0; \
	for cfg in $(CORE_CONFIGS); do \
	  cfg_failed=0; \
	  lines=$$(grep -cE '^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed' $(CORE_BUILD)/$$cfg.log 2>/dev/null); \
	  [ "$${lines:-0}" -gt 0 ] || { echo "test_core: $$cfg produced no results"; cfg_failed=1; }; \
	  while read -r tag pass word1 fail word2 rest; do \
	    passed=$$((passed + pass)); cfg_failed=$$((cfg_failed + fail)); \
	  done < <(grep -E '^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed' $(CORE_BUILD)/$$cfg.log 2>/dev/null | tr -d ','); \
	  case " $(CORE_KNOWN) " in \
	    *" $$cfg "*) [ $$cfg_failed -eq 0 ] || echo "test_core: $$cfg failed $$cfg_failed checks, a known issue"; \
	      known=$$((known + cfg_failed));; \
	    *) failed=$$((failed + cfg_failed));; \
	  esac; \
	done; \
	echo "test_core: $(words $(CORE_CONFIGS)) configurations"; \
	echo "$$passed passed, $$failed failed, $$known failed in known issues"; \
	[ $$failed -eq 0 ]

# Run the builds and cases that CI leaves out, in a folder of their own
test_core_long:
	@echo "test_core_long: builds $(CORE_LONG_RUN_CONFIGS)"
	@$(MAKE) --no-print-directory test_core CORE_BUILD=$(BUILD)/core_long CORE_CONFIGS="$(CORE_LONG_RUN_CONFIGS)" \
	  $(CORE_LONG_CASE_SETTINGS)
