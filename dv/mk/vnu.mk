# Variable-node unit and radix select: lint, elaboration and unit tests

TESTS += test_vnu
LINT_TOPS += nbl_vnu nbl_rsel
ELAB_TOPS += nbl_vnu

VNU_BUILD := $(BUILD)/vnu
VNU_SEED ?= 1
VNU_ROWS ?= 40
VNU_VEC = $(VNU_BUILD)/vec_s$(VNU_SEED)_r$(VNU_ROWS)
VNU_RTL := rtl/nbl_pkg.sv rtl/nbl_recover.sv rtl/nbl_vnu_lowest.sv rtl/nbl_vnu_count.sv \
	rtl/nbl_vnu_prefix.sv rtl/nbl_vnu_min.sv rtl/nbl_vnu_first.sv rtl/nbl_vnu_winners.sv rtl/nbl_vec_unpack.sv \
	rtl/nbl_vec_pack.sv rtl/nbl_rsel.sv rtl/nbl_vnu_front.sv rtl/nbl_vnu.sv
VNU_VERILATOR_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Builds as LANES-NM-GF_PMAX
VNU_CONFIGS := 8-16-6 4-12-6 2-8-5 8-16-5 8-24-8

# The GF(256) build at half the lanes runs outside CI (make test_units_long), because no shipped figure uses it
VNU_LONG_CONFIGS := 4-24-8
RSEL_CONFIGS := 8-16-6 2-8-5 8-24-8
VNU_RUNS := $(VNU_CONFIGS:%=test_vnu_%)
RSEL_RUNS := $(RSEL_CONFIGS:%=test_rsel_%)

.PHONY: test_vnu $(VNU_RUNS) $(RSEL_RUNS)

# Generate the vectors of one configuration from the model
$(VNU_VEC)_%/counts.hex: dv/tb/vnu/vnu_vectors.py $(wildcard dv/model/nblmodel/*.py)
	@mkdir -p $(VNU_BUILD)
	@set -- $$(echo $* | tr - ' '); \
	$(PYTHON) dv/tb/vnu/vnu_vectors.py --nm $$2 --pmax $$3 --seed $(VNU_SEED) --rows $(VNU_ROWS) \
	  --out $(VNU_VEC)_$*

# Set the field envelope of the compile from GF_PMAX
vnu_define = $(if $(filter 7 8,$(lastword $(subst -, ,$(1)))),+define+NBL_GF_PMAX=$(lastword $(subst -, ,$(1))))

# Build and run the variable-node testbench of one configuration
$(VNU_RUNS): test_vnu_%: $(VNU_VEC)_%/counts.hex
	@set -o pipefail; cfg=$*; set -- $$(echo $$cfg | tr - ' '); \
	rm -f $(VNU_BUILD)/vnu_$$cfg.log $(VNU_BUILD)/vnu_$$cfg.status; \
	echo "test_vnu: LANES=$$1 NM=$$2 GF_PMAX=$$3 build"; \
	$(VERILATOR) $(VNU_VERILATOR_FLAGS) $(call vnu_define,$*) -Irtl $(VNU_RTL) dv/tb/vnu/tb_vnu.sv --top-module tb_vnu \
	  -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -Mdir $(VNU_BUILD)/obj_vnu_$$cfg -o tb_vnu \
	  > $(VNU_BUILD)/vnu_$$cfg.build.log 2>&1 \
	&& $(VNU_BUILD)/obj_vnu_$$cfg/tb_vnu +vectors=$(VNU_VEC)_$$cfg \
	  +verilator+rand+reset+2 +verilator+seed+$(VNU_SEED) 2>&1 \
	  | sed -u "s/^/[vnu $$cfg] /" | tee $(VNU_BUILD)/vnu_$$cfg.log; \
	echo $$? > $(VNU_BUILD)/vnu_$$cfg.status

# Build and run the select testbench of one configuration
$(RSEL_RUNS): test_rsel_%: $(VNU_VEC)_%/counts.hex
	@set -o pipefail; cfg=$*; set -- $$(echo $$cfg | tr - ' '); \
	rm -f $(VNU_BUILD)/rsel_$$cfg.log $(VNU_BUILD)/rsel_$$cfg.status; \
	echo "test_vnu: select LANES=$$1 NM=$$2 GF_PMAX=$$3 build"; \
	$(VERILATOR) $(VNU_VERILATOR_FLAGS) $(call vnu_define,$*) -Irtl $(VNU_RTL) dv/tb/vnu/tb_rsel.sv --top-module tb_rsel \
	  -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -Mdir $(VNU_BUILD)/obj_rsel_$$cfg -o tb_rsel \
	  > $(VNU_BUILD)/rsel_$$cfg.build.log 2>&1 \
	&& $(VNU_BUILD)/obj_rsel_$$cfg/tb_rsel +vectors=$(VNU_VEC)_$$cfg \
	  +verilator+rand+reset+2 +verilator+seed+$(VNU_SEED) 2>&1 \
	  | sed -u "s/^/[rsel $$cfg] /" | tee $(VNU_BUILD)/rsel_$$cfg.log; \
	echo $$? > $(VNU_BUILD)/rsel_$$cfg.status

# Sum the results of every run; a run without its summary line counts as a failure
test_vnu: $(VNU_RUNS) $(RSEL_RUNS)
	@passed=0; failed=0; \
	for run in $(VNU_CONFIGS:%=vnu_%) $(RSEL_CONFIGS:%=rsel_%); do \
	  line=$$(grep -E '^\[[a-z]+ [-0-9]+\] [0-9]+ passed, [0-9]+ failed$$' $(VNU_BUILD)/$$run.log 2>/dev/null \
	    | tail -n 1 | cut -d' ' -f3-); \
	  status=$$(cat $(VNU_BUILD)/$$run.status 2>/dev/null || echo missing); \
	  if [ -n "$$line" ]; then \
	    set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  fi; \
	  if [ -z "$$line" ] || { [ "$$status" != 0 ] && [ "$$3" = 0 ]; }; then \
	    echo "test_vnu: $$run did not finish cleanly (status $$status), see $(VNU_BUILD)/$$run.build.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test_vnu: $(words $(VNU_CONFIGS)) variable-node and $(words $(RSEL_CONFIGS)) select configurations"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
