# Staging, channel vector, encoder and output test

TESTS += test_stage
LINT_TOPS += nbl_ratemat nbl_symllr nbl_enc nbl_out
ELAB_TOPS += nbl_ratemat nbl_symllr nbl_enc nbl_out

STAGE_BUILD := $(BUILD)/stage
STAGE_RTL := rtl/nbl_pkg.sv rtl/nbl_ratemat.sv rtl/nbl_symllr.sv rtl/nbl_enc_walk.sv \
	rtl/nbl_enc_mac.sv rtl/nbl_enc.sv rtl/nbl_out.sv
STAGE_TB := dv/tb/stage/tb_stage_dma.sv dv/tb/stage/tb_stage.sv
STAGE_SEED ?= 5

# Testbench warnings are not fatal here because make lint checks the RTL with -Wall.
# Other modules (RAM wrapper, the variable-node lanes that truncate the channel vectors) are found in
# rtl/ by name.
STAGE_VFLAGS := --binary --timing --assert -Wno-fatal -j $(VERILATOR_JOBS) -Irtl -y rtl \
	--x-assign unique --x-initial unique

# Builds as LANES-NM-GF_PMAX, each with its run list. A GF_PMAX 8 build also sets the field envelope of the
# package. The default build with the long cases (list6) and the GF(256) builds at LANES 8 and 4 run outside CI
# (make test_stage_long) to keep CI on 2 cores within its time, because the top-level tests of CI stage through
# the same units at those builds. The cases of 1512 symbols at NM 24 run on the GF(256) build in
# make test_stage_nm24 (list8), because they take about 230 s of CPU.
STAGE_CONFIGS := 4-8-6 2-12-5
STAGE_LIST_8-16-6 := list6
STAGE_LIST_4-8-6 := list6s
STAGE_LIST_2-12-5 := list5
STAGE_LIST_8-24-8 := list8s
STAGE_LIST_4-24-8 := list8s
STAGE_DEFINES_8-24-8 := +define+NBL_GF_PMAX=8
STAGE_DEFINES_4-24-8 := +define+NBL_GF_PMAX=8
STAGE_RUNS := $(STAGE_CONFIGS:%=test_stage_%)

.PHONY: test_stage test_stage_nm24 stage_cases $(STAGE_RUNS)

# Write the combining cases and the run list of each field size
stage_cases:
	@mkdir -p $(STAGE_BUILD)
	@echo "test_stage: combining cases and run lists"
	@$(PYTHON) dv/tb/stage/stage_cases.py --out $(STAGE_BUILD)/cases \
	  --list 6:$(STAGE_BUILD)/list6.txt --list 6:$(STAGE_BUILD)/list6s.txt:short \
	  --list 5:$(STAGE_BUILD)/list5.txt --list 8:$(STAGE_BUILD)/list8.txt \
	  --list 8:$(STAGE_BUILD)/list8s.txt:short

# Build and run one configuration from a random initial state
$(STAGE_RUNS): test_stage_%: stage_cases
	@set -o pipefail; cfg=$*; set -- $$(echo $$cfg | tr - ' '); \
	rm -f $(STAGE_BUILD)/$$cfg.log $(STAGE_BUILD)/$$cfg.status; \
	echo "test_stage: LANES=$$1 NM=$$2 GF_PMAX=$$3 build"; \
	$(VERILATOR) $(STAGE_VFLAGS) $(STAGE_DEFINES_$*) $(STAGE_RTL) $(STAGE_TB) --top-module tb_stage \
	  -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -Mdir $(STAGE_BUILD)/obj_$$cfg -o tb_stage \
	  > $(STAGE_BUILD)/$$cfg.build.log 2>&1 \
	&& $(STAGE_BUILD)/obj_$$cfg/tb_stage +cases=$(STAGE_BUILD)/$(STAGE_LIST_$*).txt \
	  +seed=$(STAGE_SEED) +verilator+seed+$(STAGE_SEED) +verilator+rand+reset+2 2>&1 \
	  | sed -u "s/^/[$$cfg] /" | tee $(STAGE_BUILD)/$$cfg.log; \
	echo $$? > $(STAGE_BUILD)/$$cfg.status

# Run the GF(256) build on its full list, with the cases of 1512 symbols at NM 24
test_stage_nm24:
	@$(MAKE) --no-print-directory test_stage STAGE_CONFIGS=8-24-8 STAGE_LIST_8-24-8=list8

# Sum the results of every configuration, with the measurements of the default build when it ran
STAGE_MEASURE_LOG = $(if $(filter 8-16-6,$(STAGE_CONFIGS)),$(STAGE_BUILD)/8-16-6.log,/dev/null)

test_stage: $(STAGE_RUNS)
	@passed=0; failed=0; \
	for cfg in $(STAGE_CONFIGS); do \
	  line=$$(grep -E '^\[[-0-9]+\] [0-9]+ passed, [0-9]+ failed$$' \
	    $(STAGE_BUILD)/$$cfg.log 2>/dev/null | tail -n 1 | cut -d' ' -f2-); \
	  status=$$(cat $(STAGE_BUILD)/$$cfg.status 2>/dev/null || echo missing); \
	  if [ -n "$$line" ]; then \
	    set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  fi; \
	  if [ -z "$$line" ] || { [ "$$status" != 0 ] && [ "$$3" = 0 ]; }; then \
	    echo "test_stage: $$cfg did not finish cleanly (status $$status)," \
	      "see $(STAGE_BUILD)/$$cfg.build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test_stage: $(words $(STAGE_CONFIGS)) configurations"; \
	awk '/stall 0%/ { on = 1 } on && /job 0 (init|staging|encode) of (1512|9072|N=1512)/ \
	  { print "test_stage: default code without stalls, " $$0 } /after case/ { on = 0 }' \
	  $(STAGE_MEASURE_LOG) 2>/dev/null | sed 's/\[8-16-6\] stage: //'; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
