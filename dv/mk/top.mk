# Top-level testbench, bus models and model replay

TESTS += test_bfm test_top test_top2_ci test_top256_ci

TOPTB_BUILD := $(BUILD)/top
TOPTB_SEED ?= 3
TOPTB_CASES := dv/tests/cases
TOPTB_BFM := dv/bfm/nbl_bfm_pkg.sv dv/bfm/nbl_axil_master_bfm.sv dv/bfm/nbl_axi_mem_bfm.sv dv/bfm/nbl_axi_checker.sv
TOPTB_SOURCES := dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv dv/tb/top/tb_top_fw.svh dv/tb/top/tb_top_tests.svh \
	dv/tb/top/tb_top_pipes.svh dv/tb/top/tb_top_pipes_err.svh dv/tb/top/tb_top_gf256.svh

# The GF(256) build (LANES 8, NM 24, GF_PMAX 8, PIPES 1) and its replays. Every GF_PMAX 8 compile sets the field
# envelope of the package with NBL_GF_PMAX as well as the configuration.
TOPTB256_BUILD := $(BUILD)/top256
TOPTB256_VFLAGS := +define+NBL_GF_PMAX=8 -GNM=24 -GPMAX=8

# Compile the top-level build with every core, because the runs wait for it
TOPTB_JOBS ?= $(NPROC)

# Testbench warnings are not fatal here because make lint checks the RTL with -Wall. The build counts the cover
# properties of the design, whose action blocks run only with --coverage-user, and collects line and branch
# coverage.
TOPTB_VFLAGS := --cc --exe --main --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-Irtl -Idv/tb/top --x-assign unique --x-initial unique --coverage-user
TOPTB_COVERAGE := --coverage-line

# One build for every test. The design is compiled at -O1 with its functions split at 1,000 statements, which
# took about 12 minutes of CPU time against 49 at -O2 unsplit, and runs at about 830 cycles a second.
TOPTB_OPT ?= -O1
TOPTB_SPLIT := --output-split-cfuncs 1000

# The replays of make sim run on a build of their own without line coverage, at -O2, because they are long
TOPTB_SIM_OPT ?= -O2

# Tests of the integrated design, each a separate run, the longest first so that make -j finishes early
TOPTB_TESTS := mixed_fields init_slow_output init_lengths layer_hazard small_codes awgn_decode back_to_back \
	early_stop_next throughput commit_behind_full dec_enc_dec encode short_after_long reset_mid axi_err_llr \
	axi_err_wstrb axi_err_out handover_bubble bubble_field_change load_cpl_full fetch_err cpl_err read_limit \
	axi_err_aw degree_one_rows bad_code gf256_refused harq commit_after_leave axi_err_stage_next regs
TOPTB_RUNS := $(TOPTB_TESTS:%=top_run_%)

# Tests that fail on the design for a listed reason: they run and are reported, and their failure does not fail
# test_top. Empty once they pass.
TOPTB_KNOWN ?=

# Wall-clock guard for a simulation that stops advancing time, where the cycle watchdog cannot fire. The longest
# run, mixed_fields, takes about 250 s on one core.
TOPTB_TIMEOUT ?= 3600

# Replay settings of make sim. The design's evaluation takes nearly all of a replay's time on one core, so the
# frames are split into runs of SIM_RUN_FRAMES, each its own simulation with seed SEED plus its index, and
# SIM_JOBS runs go at once. The split sets the bus timing of each frame but not its decode, so give
# SIM_RUN_FRAMES to repeat a replay exactly on a machine with another core count.
TEST ?= awgn_decode
CODE ?= g64_r56
EBN0 ?= 3.5
FRAMES ?= 200
SEED ?= 7
SIM_DIR := $(BUILD)/sim/$(CODE)_$(EBN0)_$(FRAMES)_$(SEED)
SIM_JOBS ?= $(NPROC)
SIM_RUN_FRAMES ?= $(shell echo $$(( ($(FRAMES) + $(SIM_JOBS) - 1) / $(SIM_JOBS) )))
SIM_RUN_COUNT := $(shell echo $$(( ($(FRAMES) + $(SIM_RUN_FRAMES) - 1) / $(SIM_RUN_FRAMES) )))
SIM_RUNS := $(addprefix sim_run_,$(shell seq 0 $$(( $(SIM_RUN_COUNT) - 1 )) 2>/dev/null))

# A code over GF(128) or GF(256) replays on the GF(256) build at NM 24, every other code on the default build.
# The field comes from the model's code table, and only when a replay asks for it.
SIM_P = $(shell $(PYTHON) -c "from nblmodel import codes; print(codes.by_name('$(CODE)').p)" 2>/dev/null)
SIM_GF256 = $(filter 7 8,$(SIM_P))
SIM_TB = $(if $(SIM_GF256),$(TOPTB256_BUILD),$(TOPTB_BUILD))/obj_sim/tb_top
SIM_NM = $(if $(SIM_GF256),24,16)

.PHONY: test_bfm test_top test_top_wip top_build top_cases sim coverage $(TOPTB_RUNS) $(SIM_RUNS)

# Bus models against each other
TOPTB_BFM_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(VERILATOR_JOBS) -Wno-fatal -Wno-lint \
	-Wno-style -Irtl -Idv/tb/top --x-assign unique --x-initial unique

test_bfm:
	@mkdir -p $(TOPTB_BUILD)
	@echo "test_bfm: build"
	@$(VERILATOR) $(TOPTB_BFM_VFLAGS) rtl/nbl_pkg.sv $(TOPTB_BFM) dv/tb/top/tb_bfm.sv --top-module tb_bfm \
	  -Mdir $(TOPTB_BUILD)/obj_bfm -o tb_bfm > $(TOPTB_BUILD)/bfm.build.log 2>&1 \
	  || { tail -20 $(TOPTB_BUILD)/bfm.build.log; echo "test_bfm: build failed"; echo "0 passed, 1 failed"; exit 1; }
	@echo "test_bfm: run (seed $(TOPTB_SEED))"
	@set -o pipefail; $(TOPTB_BUILD)/obj_bfm/tb_bfm +SEED=$(TOPTB_SEED) 2>&1 | tee $(TOPTB_BUILD)/bfm.log
	@grep -qE "^[0-9]+ passed, 0 failed$$" $(TOPTB_BUILD)/bfm.log

# Streams that the model writes at test time: encoder loopback and HARQ pairs
top_cases: $(TOPTB_BUILD)/cases/streams.done

$(TOPTB_BUILD)/cases/streams.done: dv/tb/top/top_cases.py $(wildcard dv/model/nblmodel/*.py) $(TOPTB_CASES)/manifest.txt
	@rm -f $@
	@mkdir -p $(TOPTB_BUILD)/cases
	@echo "top_cases: loopback and HARQ streams from the model"
	@set -e; for name in enc_g16_z8_r1 enc_small enc_g64_r56; do \
	  $(PYTHON) dv/tb/top/top_cases.py loopback --case $(TOPTB_CASES)/$$name \
	    --out $(TOPTB_BUILD)/cases/loop_$$name; \
	done
	@$(PYTHON) dv/tb/top/top_cases.py harq --code g64_z21 --pairs 6 --ebn0 4.0 --out $(TOPTB_BUILD)/cases/harq_g64_z21
	@$(PYTHON) -m nblmodel schedule --code g64_r56 > $(TOPTB_BUILD)/schedule.txt
	@sed -n 's/^  ordering rule:.* = \([0-9]*\) per codeword.*/\1/p' $(TOPTB_BUILD)/schedule.txt \
	  > $(TOPTB_BUILD)/predicted.txt
	@echo "top_cases: model predicts $$(cat $(TOPTB_BUILD)/predicted.txt) cycles per codeword"
	@sed -n 's/^  two cores, ordering rule:.* = \([0-9]*\) per codeword.*/\1/p' $(TOPTB_BUILD)/schedule.txt \
	  > $(TOPTB_BUILD)/predicted2.txt
	@grep -qxE '[0-9]+' $(TOPTB_BUILD)/predicted2.txt \
	  || { echo "top_cases: FAILED, no two-core line in the model's schedule output"; rm -f $(TOPTB_BUILD)/predicted2.txt; \
	       exit 1; }
	@echo "top_cases: model predicts $$(cat $(TOPTB_BUILD)/predicted2.txt) cycles per codeword with two cores"
	@touch $@

# Build of the default configuration
top_build: $(TOPTB_BUILD)/obj/tb_top

TOPTB_DEPS := dv/mk/top.mk dv/tb/top/tb_compile.sh $(TOPTB_SOURCES) $(TOPTB_BFM) $(shell cat $(RTL_F) 2>/dev/null) \
	$(RTL_F)

$(TOPTB_BUILD)/obj/tb_top: $(TOPTB_DEPS)
	@mkdir -p $(TOPTB_BUILD)
	@echo "test_top: build, log in $(TOPTB_BUILD)/build.log"
	@start=$$(date +%s); rm -rf $(TOPTB_BUILD)/obj; \
	{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB_COVERAGE) $(TOPTB_SPLIT) -f $(RTL_F) $(TOPTB_BFM) dv/tb/top/tb_top_pkg.sv \
	    dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(TOPTB_BUILD)/obj -o tb_top \
	  && dv/tb/top/tb_compile.sh $(TOPTB_BUILD)/obj Vtb_top $(TOPTB_OPT) $(TOPTB_JOBS); } \
	  > $(TOPTB_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOPTB_BUILD)/build.log; echo "test_top: build failed"; rm -f $@; exit 1; }; \
	echo "test_top: build took $$(( $$(date +%s) - start )) s"

$(TOPTB_BUILD)/obj_sim/tb_top: $(TOPTB_DEPS)
	@mkdir -p $(TOPTB_BUILD)
	@echo "sim: build, log in $(TOPTB_BUILD)/build_sim.log"
	@start=$$(date +%s); rm -rf $(TOPTB_BUILD)/obj_sim; \
	{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB_SPLIT) -f $(RTL_F) $(TOPTB_BFM) dv/tb/top/tb_top_pkg.sv \
	    dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(TOPTB_BUILD)/obj_sim -o tb_top \
	  && dv/tb/top/tb_compile.sh $(TOPTB_BUILD)/obj_sim Vtb_top $(TOPTB_SIM_OPT) $(TOPTB_JOBS); } \
	  > $(TOPTB_BUILD)/build_sim.log 2>&1 \
	  || { tail -30 $(TOPTB_BUILD)/build_sim.log; echo "sim: build failed"; rm -f $@; exit 1; }; \
	echo "sim: build took $$(( $$(date +%s) - start )) s"

$(TOPTB256_BUILD)/obj_sim/tb_top: $(TOPTB_DEPS)
	@mkdir -p $(TOPTB256_BUILD)
	@echo "sim: build of the GF(256) configuration, log in $(TOPTB256_BUILD)/build_sim.log"
	@start=$$(date +%s); rm -rf $(TOPTB256_BUILD)/obj_sim; \
	{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB_SPLIT) $(TOPTB256_VFLAGS) -f $(RTL_F) $(TOPTB_BFM) dv/tb/top/tb_top_pkg.sv \
	    dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(TOPTB256_BUILD)/obj_sim -o tb_top \
	  && dv/tb/top/tb_compile.sh $(TOPTB256_BUILD)/obj_sim Vtb_top $(TOPTB_SIM_OPT) $(TOPTB_JOBS); } \
	  > $(TOPTB256_BUILD)/build_sim.log 2>&1 \
	  || { tail -30 $(TOPTB256_BUILD)/build_sim.log; echo "sim: build failed"; rm -f $@; exit 1; }; \
	echo "sim: build took $$(( $$(date +%s) - start )) s"

# Run one test on its build and keep its log, exit status and start and end times in milliseconds
$(TOPTB_RUNS): $(TOPTB_BUILD)/obj/tb_top top_cases

$(TOPTB_RUNS): top_run_%:
	@rm -f $(TOPTB_BUILD)/$*.log $(TOPTB_BUILD)/$*.status $(TOPTB_BUILD)/$*.time $(TOPTB_BUILD)/cov/$*.dat
	@mkdir -p $(TOPTB_BUILD)/cov
	@echo "test_top: $* started (seed $(TOPTB_SEED))"
	@start=$$(date +%s%3N); \
	timeout $(TOPTB_TIMEOUT) $(TOPTB_BUILD)/obj/tb_top +TEST=$* +SEED=$(TOPTB_SEED) +CASES=$(TOPTB_CASES) \
	  +WORK=$(TOPTB_BUILD)/cases +PREDICTED=$$(cat $(TOPTB_BUILD)/predicted.txt) \
	  +verilator+seed+$(TOPTB_SEED) +verilator+rand+reset+2 +verilator+coverage+file+$(TOPTB_BUILD)/cov/$*.dat \
	  > $(TOPTB_BUILD)/$*.log 2>&1; \
	echo $$? > $(TOPTB_BUILD)/$*.status; \
	end=$$(date +%s%3N); \
	echo "$$start $$end" > $(TOPTB_BUILD)/$*.time; \
	grep -E "FAIL|throughput:|watchdog|Assertion|%Error" $(TOPTB_BUILD)/$*.log | head -20 | sed "s/^/[$*] /"; \
	tally=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TOPTB_BUILD)/$*.log | tail -n 1); \
	echo "test_top: $* finished in $$(( (end - start) / 1000 )) s: $${tally:-no tally, exit status $$(cat $(TOPTB_BUILD)/$*.status)}"

# Every top-level test from one build, run in parallel under make -j, then results, wall times and cover points
test_top: $(TOPTB_RUNS)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB_BUILD) --tests "$(TOPTB_TESTS)" --known "$(TOPTB_KNOWN)"

test_top_wip: test_top

# The build with two decode pipelines runs the whole suite and the tests written for it, the longest first, on
# a build of its own
TOPTB2_BUILD := $(BUILD)/top2
TOPTB2_TESTS := mixed_fields init_slow_output init_lengths layer_hazard small_codes awgn_decode back_to_back \
	throughput2 et_alternate axi_err_out_cores commit_behind_full commit_unused commit_core1 dec_enc_dec_dec \
	early_stop_next throughput encode short_after_long stage_err_busy dec_enc_dec reset_busy fields_cpl_full \
	axi_err_wstrb bubble_field_change axi_err_llr dispatch_beside_output handover_bubble axi_err_out reset_mid \
	load_cpl_full fetch_err cpl_err read_limit degree_one_rows bad_code gf256_refused axi_err_aw harq commit_after_leave regs
TOPTB2_RUNS := $(TOPTB2_TESTS:%=top2_run_%)
TOPTB2_KNOWN ?=

# The build of CI collects no line coverage, which more than doubled the run time of every test of this build.
# make coverage_top2 runs the whole suite on a build with line coverage in a folder of its own.
TOPTB2_COVERAGE ?=

# Tests of the suite that CI runs on the release build only, the longest of those whose cover points other tests
# of the two-pipeline build also hit. make test_top2 runs them with the rest, and make test_top2_long alone.
TOPTB2_LONG_TESTS := mixed_fields init_slow_output init_lengths layer_hazard awgn_decode back_to_back \
	early_stop_next throughput encode dec_enc_dec bubble_field_change reset_mid commit_behind_full short_after_long \
	axi_err_llr axi_err_out axi_err_aw harq bad_code gf256_refused
TOPTB2_CI_TESTS := $(filter-out $(TOPTB2_LONG_TESTS),$(TOPTB2_TESTS))

.PHONY: test_top2 test_top2_ci test_top2_long top2_build $(TOPTB2_RUNS)

top2_build: $(TOPTB2_BUILD)/obj/tb_top

$(TOPTB2_BUILD)/obj/tb_top: $(TOPTB_DEPS)
	@mkdir -p $(TOPTB2_BUILD)
	@echo "test_top2: build with two pipelines, log in $(TOPTB2_BUILD)/build.log"
	@start=$$(date +%s); rm -rf $(TOPTB2_BUILD)/obj; \
	{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB2_COVERAGE) $(TOPTB_SPLIT) -GPIPES=2 -f $(RTL_F) $(TOPTB_BFM) \
	    dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(TOPTB2_BUILD)/obj -o tb_top \
	  && dv/tb/top/tb_compile.sh $(TOPTB2_BUILD)/obj Vtb_top $(TOPTB_OPT) $(TOPTB_JOBS); } \
	  > $(TOPTB2_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOPTB2_BUILD)/build.log; echo "test_top2: build failed"; rm -f $@; exit 1; }; \
	echo "test_top2: build took $$(( $$(date +%s) - start )) s"

$(TOPTB2_RUNS): $(TOPTB2_BUILD)/obj/tb_top top_cases

$(TOPTB2_RUNS): top2_run_%:
	@rm -f $(TOPTB2_BUILD)/$*.log $(TOPTB2_BUILD)/$*.status $(TOPTB2_BUILD)/$*.time $(TOPTB2_BUILD)/cov/$*.dat
	@mkdir -p $(TOPTB2_BUILD)/cov
	@grep -qxE '[0-9]+' $(TOPTB_BUILD)/predicted2.txt 2>/dev/null \
	  || { echo "test_top2: $* FAILED, $(TOPTB_BUILD)/predicted2.txt holds no two-core prediction"; exit 1; }
	@echo "test_top2: $* started (seed $(TOPTB_SEED))"
	@start=$$(date +%s%3N); \
	timeout $(TOPTB_TIMEOUT) $(TOPTB2_BUILD)/obj/tb_top +TEST=$* +SEED=$(TOPTB_SEED) +CASES=$(TOPTB_CASES) \
	  +WORK=$(TOPTB_BUILD)/cases +PREDICTED=$$(cat $(TOPTB_BUILD)/predicted.txt) \
	  +PREDICTED2=$$(cat $(TOPTB_BUILD)/predicted2.txt) \
	  +verilator+seed+$(TOPTB_SEED) +verilator+rand+reset+2 +verilator+coverage+file+$(TOPTB2_BUILD)/cov/$*.dat \
	  > $(TOPTB2_BUILD)/$*.log 2>&1; \
	echo $$? > $(TOPTB2_BUILD)/$*.status; \
	end=$$(date +%s%3N); \
	echo "$$start $$end" > $(TOPTB2_BUILD)/$*.time; \
	grep -E "FAIL|throughput:|watchdog|Assertion|%Error" $(TOPTB2_BUILD)/$*.log | head -20 | sed "s/^/[2:$*] /"; \
	tally=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TOPTB2_BUILD)/$*.log | tail -n 1); \
	echo "test_top2: $* finished in $$(( (end - start) / 1000 )) s: $${tally:-no tally, exit status $$(cat $(TOPTB2_BUILD)/$*.status)}"

test_top2: $(TOPTB2_RUNS)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB2_BUILD) --tests "$(TOPTB2_TESTS)" --known "$(TOPTB2_KNOWN)" \
	  --pipes 2

# Every cover point of the build must be hit by the tests of CI alone
test_top2_ci: $(TOPTB2_CI_TESTS:%=top2_run_%)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB2_BUILD) --tests "$(TOPTB2_CI_TESTS)" \
	  --known "$(TOPTB2_KNOWN)" --pipes 2 --all-cover

test_top2_long: $(TOPTB2_LONG_TESTS:%=top2_run_%)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB2_BUILD) --tests "$(TOPTB2_LONG_TESTS)" \
	  --known "$(TOPTB2_KNOWN)" --pipes 2

# Tests of the GF(256) build on a build of its own: the short runs that CI takes through make test, then the long
# ones that only make test_top256 adds
TOPTB256_CI_TESTS := axi_err_llr256 fields256 punct256 short256 harq256 rank256 regs
TOPTB256_LONG_TESTS := throughput256 throughput256_g64 gf256_codes gf128_codes mixed256 reset_mid256
TOPTB256_TESTS := $(TOPTB256_LONG_TESTS) $(TOPTB256_CI_TESTS)
TOPTB256_RUNS := $(TOPTB256_TESTS:%=top256_run_%)

# Tests that fail on the design for a listed reason, reported as those of test_top. Empty once they pass.
TOPTB256_KNOWN ?=

# Depths of the GF(256) build at GF(256) and at GF(64) (P1, P2 and basis latency, as the design chapter states
# them), from which the model predicts the cycles per codeword of throughput256 and throughput256_g64
TOPTB256_DEPTHS_G256 ?= --p1 21 --p2 24 --basis 60
TOPTB256_DEPTHS_G64 ?= --p1 21 --p2 24 --basis 42

.PHONY: test_top256 test_top256_ci test_top256_long top256_build top256_cases top256_predicted $(TOPTB256_RUNS)

top256_build: $(TOPTB256_BUILD)/obj/tb_top

$(TOPTB256_BUILD)/obj/tb_top: $(TOPTB_DEPS)
	@mkdir -p $(TOPTB256_BUILD)
	@echo "test_top256: build of the GF(256) configuration, log in $(TOPTB256_BUILD)/build.log"
	@start=$$(date +%s); rm -rf $(TOPTB256_BUILD)/obj; \
	{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB_COVERAGE) $(TOPTB_SPLIT) $(TOPTB256_VFLAGS) -f $(RTL_F) $(TOPTB_BFM) \
	    dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(TOPTB256_BUILD)/obj -o tb_top \
	  && dv/tb/top/tb_compile.sh $(TOPTB256_BUILD)/obj Vtb_top $(TOPTB_OPT) $(TOPTB_JOBS); } \
	  > $(TOPTB256_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOPTB256_BUILD)/build.log; echo "test_top256: build failed"; rm -f $@; exit 1; }; \
	echo "test_top256: build took $$(( $$(date +%s) - start )) s"

# Loopback streams of the GF(256) build, written by the model
top256_cases: $(TOPTB256_BUILD)/cases/streams.done

$(TOPTB256_BUILD)/cases/streams.done: dv/tb/top/top_cases.py $(wildcard dv/model/nblmodel/*.py) $(TOPTB_CASES)/manifest.txt
	@rm -f $@
	@mkdir -p $(TOPTB256_BUILD)/cases
	@echo "top256_cases: loopback streams from the model"
	@set -e; for name in nm24_g256_r56 nm24_g128_r56; do \
	  $(PYTHON) dv/tb/top/top_cases.py loopback --case $(TOPTB_CASES)/$$name \
	    --out $(TOPTB256_BUILD)/cases/loop_$$name; \
	done
	@touch $@

# Cycle predictions of the model at the depths of the build. Without the depths the files stay empty, and the
# throughput tests fail their comparison with the model.
top256_predicted:
	@rm -f $(TOPTB256_BUILD)/predicted_g256_r56.txt $(TOPTB256_BUILD)/predicted_g64_r56.txt
	@mkdir -p $(TOPTB256_BUILD)
	@set -e; for code in g256_r56 g64_r56; do \
	  depths="$(TOPTB256_DEPTHS_G256)"; [ $$code = g64_r56 ] && depths="$(TOPTB256_DEPTHS_G64)"; \
	  touch $(TOPTB256_BUILD)/predicted_$$code.txt; \
	  if [ -z "$$depths" ]; then \
	    echo "top256_predicted: no depths of the GF(256) build for $$code, so no prediction"; continue; fi; \
	  $(PYTHON) -m nblmodel schedule --code $$code $$depths --pipes 1 > $(TOPTB256_BUILD)/schedule_$$code.txt; \
	  sed -n 's/^  ordering rule:.* = \([0-9]*\) per codeword.*/\1/p' $(TOPTB256_BUILD)/schedule_$$code.txt \
	    > $(TOPTB256_BUILD)/predicted_$$code.txt; \
	  echo "top256_predicted: model predicts $$(cat $(TOPTB256_BUILD)/predicted_$$code.txt) cycles per codeword of $$code ($$depths)"; \
	done

top256_run_throughput256 top256_run_throughput256_g64: top256_predicted

$(TOPTB256_RUNS): $(TOPTB256_BUILD)/obj/tb_top top256_cases

$(TOPTB256_RUNS): top256_run_%:
	@rm -f $(TOPTB256_BUILD)/$*.log $(TOPTB256_BUILD)/$*.status $(TOPTB256_BUILD)/$*.time $(TOPTB256_BUILD)/cov/$*.dat
	@mkdir -p $(TOPTB256_BUILD)/cov
	@echo "test_top256: $* started (seed $(TOPTB_SEED))"
	@start=$$(date +%s%3N); \
	timeout $(TOPTB_TIMEOUT) $(TOPTB256_BUILD)/obj/tb_top +TEST=$* +SEED=$(TOPTB_SEED) +CASES=$(TOPTB_CASES) \
	  +WORK=$(TOPTB256_BUILD)/cases +PREDICTED=$$(cat $(TOPTB256_BUILD)/predicted_g256_r56.txt 2>/dev/null) \
	  +PREDICTED_G64=$$(cat $(TOPTB256_BUILD)/predicted_g64_r56.txt 2>/dev/null) \
	  +verilator+seed+$(TOPTB_SEED) +verilator+rand+reset+2 +verilator+coverage+file+$(TOPTB256_BUILD)/cov/$*.dat \
	  > $(TOPTB256_BUILD)/$*.log 2>&1; \
	echo $$? > $(TOPTB256_BUILD)/$*.status; \
	end=$$(date +%s%3N); \
	echo "$$start $$end" > $(TOPTB256_BUILD)/$*.time; \
	grep -E "FAIL|throughput:|watchdog|Assertion|%Error" $(TOPTB256_BUILD)/$*.log | head -20 | sed "s/^/[256:$*] /"; \
	tally=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TOPTB256_BUILD)/$*.log | tail -n 1); \
	echo "test_top256: $* finished in $$(( (end - start) / 1000 )) s: $${tally:-no tally, exit status $$(cat $(TOPTB256_BUILD)/$*.status)}"

test_top256: $(TOPTB256_RUNS)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB256_BUILD) --tests "$(TOPTB256_TESTS)" --known "$(TOPTB256_KNOWN)" \
	  --build gf256

test_top256_long: $(TOPTB256_LONG_TESTS:%=top256_run_%)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB256_BUILD) --tests "$(TOPTB256_LONG_TESTS)" \
	  --known "$(TOPTB256_KNOWN)" --build gf256

test_top256_ci: $(TOPTB256_CI_TESTS:%=top256_run_%)
	@$(PYTHON) dv/tb/top/top_summary.py --dir $(TOPTB256_BUILD) --tests "$(TOPTB256_CI_TESTS)" \
	  --known "$(TOPTB256_KNOWN)" --build gf256

# Merge the coverage of the top-level runs of each build and compare it with the target. The GF(256) build
# merges the runs of CI by name, so that a missing run fails and a long run left from make test_top256 is not
# counted.
coverage:
	@echo "coverage: RTL lines and branches over the top-level runs in $(TOPTB_BUILD)/cov"
	@$(PYTHON) dv/cov/coverage_report.py --data $(TOPTB_BUILD)/cov --out $(BUILD)/coverage
	@echo "coverage: RTL lines and branches over the GF(256) runs of make test_top256_ci in $(TOPTB256_BUILD)/cov"
	@$(PYTHON) dv/cov/coverage_report.py --data $(TOPTB256_BUILD)/cov --runs "$(TOPTB256_CI_TESTS)" \
	  --out $(BUILD)/coverage256

# Line and branch coverage of the build with two pipelines over its whole suite, outside CI
TOPTB2_COV_BUILD := $(BUILD)/top2_cov
.PHONY: coverage_top2
coverage_top2:
	@$(MAKE) --no-print-directory test_top2 TOPTB2_BUILD=$(TOPTB2_COV_BUILD) TOPTB2_COVERAGE=$(TOPTB_COVERAGE)
	@echo "coverage: RTL lines and branches over the runs with two pipelines of make test_top2 in $(TOPTB2_COV_BUILD)/cov"
	@$(PYTHON) dv/cov/coverage_report.py --data $(TOPTB2_COV_BUILD)/cov --runs "$(TOPTB2_TESTS)" --out $(BUILD)/coverage2

# Replay frames that the model makes, for example
# make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7
# The model writes the frames before the build, so that a missing Python package fails within seconds.
sim:
	@test "$(TEST)" = awgn_decode \
	  || { echo "sim: FAILED, TEST=$(TEST) does not replay frames, only awgn_decode does"; exit 1; }
	@start=$$(date +%s); $(MAKE) --no-print-directory $(SIM_DIR)/frames.done; \
	echo "sim: frames ready after $$(( $$(date +%s) - start )) s"
	@sim_tb=$(SIM_TB); echo "sim: build of $$sim_tb, several minutes on first use"; \
	$(MAKE) --no-print-directory $$sim_tb
	@rm -f $(SIM_DIR)/$(TEST).log $(SIM_DIR)/$(TEST)_run*.log $(SIM_DIR)/$(TEST)_run*.status \
	  $(SIM_DIR)/coverage_run*.dat
	@echo "sim: $(TEST) replays $(SIM_DIR) in $(SIM_RUN_COUNT) runs of up to $(SIM_RUN_FRAMES) frames, $(SIM_JOBS) at once"
	@start=$$(date +%s); $(MAKE) --no-print-directory -j$(SIM_JOBS) $(SIM_RUNS) SIM_TB=$(SIM_TB); \
	echo "sim: runs took $$(( $$(date +%s) - start )) s"
	@set -o pipefail; $(PYTHON) dv/tb/top/sim_summary.py --dir $(SIM_DIR) --test $(TEST) --runs $(SIM_RUN_COUNT) \
	  --frames $(FRAMES) | tee $(SIM_DIR)/$(TEST).log \
	  || { echo "sim: FAILED, see the logs $(SIM_DIR)/$(TEST)_run*.log"; exit 1; }
	@grep -q "^sim: [0-9]* frames run" $(SIM_DIR)/$(TEST).log \
	  || { echo "sim: FAILED, the runs printed no frame summary"; exit 1; }
	@echo "sim: passed"

# One run of a replay: frames FIRST to FIRST + SIM_RUN_FRAMES - 1, with its log and exit status
$(SIM_RUNS): sim_run_%:
	@first=$$(( $* * $(SIM_RUN_FRAMES) )); last=$$(( first + $(SIM_RUN_FRAMES) < $(FRAMES) ? \
	  first + $(SIM_RUN_FRAMES) - 1 : $(FRAMES) - 1 )); log=$(SIM_DIR)/$(TEST)_run$*; start=$$(date +%s); \
	echo "sim: run $* started, frames $$first to $$last, seed $$(( $(SEED) + $* )), log in $$log.log"; \
	timeout $(TOPTB_TIMEOUT) $(SIM_TB) +TEST=$(TEST) +SEED=$$(( $(SEED) + $* )) \
	  +CASE=$(SIM_DIR) +CASES=$(TOPTB_CASES) +WORK=$(TOPTB_BUILD)/cases +FIRST=$$first +FRAMES=$(SIM_RUN_FRAMES) \
	  +WATCHDOG=$$(( $(SIM_RUN_FRAMES) * 200000 + 2000000 )) +verilator+seed+$$(( $(SEED) + $* )) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(SIM_DIR)/coverage_run$*.dat > $$log.log 2>&1; \
	echo $$? > $$log.status; \
	grep -E "FAIL|watchdog|Assertion|%Error|^sim:" $$log.log | head -20 | sed "s/^/[run $*] /"; \
	echo "sim: run $* finished in $$(( $$(date +%s) - start )) s: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log.log \
	  | tail -n 1 || true)"

# Frames of one setting, written again only when the model changes
$(BUILD)/sim/%/frames.done: $(wildcard dv/model/nblmodel/*.py)
	@rm -f $@
	@mkdir -p $(@D)
	@nm=$(SIM_NM); echo "sim: model writes $(FRAMES) frames of $(CODE) at $(EBN0) dB with seed $(SEED) for NM $$nm into $(@D)"; \
	$(PYTHON) -m nblmodel frames --code $(CODE) --ebn0 $(EBN0) --frames $(FRAMES) --seed $(SEED) --nm $$nm --out $(@D) \
	  || { echo "sim: FAILED, the model wrote no frames (it needs the packages of dv/model/requirements.txt)"; \
	       exit 1; }
	@touch $@
