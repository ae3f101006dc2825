# Host interface: lint, elaboration and unit test

LINT_TOPS += nbl_host
ELAB_TOPS += nbl_host
TESTS += test_host

HOST_BUILD = $(BUILD)/host
HOST_SEED ?= 1

# STOP_FIRST=1 ends the run at its first failing check
HOST_PLUSARGS := +verilator+seed+$(HOST_SEED) $(if $(filter 1,$(STOP_FIRST)),+stop_first=1)

# Builds as LANES-NM-GF_PMAX, LANES-NM-GF_PMAX-SLOTS-SLOT_ENTRIES for a build with fewer code slots, or
# LANES-NM-GF_PMAX-SLOTS-SLOT_ENTRIES-PIPES for a build with two decode cores
HOST_CONFIGS := 8-16-6 2-8-5 8-16-6-2-48 8-16-6-4-96-2 8-16-6-2-32-2 8-24-8 8-24-8-2-48
HOST_RUNS := $(HOST_CONFIGS:%=test_host_%)

.PHONY: test_host $(HOST_RUNS)
test_host: $(HOST_RUNS)

# Build and run one configuration
$(HOST_RUNS): test_host_%:
	@mkdir -p $(HOST_BUILD)
	@set -- $$(echo $* | tr - ' '); envelope=$$(( $$3 > 6 ? $$3 : 6 )); \
	echo "test_host: LANES=$$1 NM=$$2 GF_PMAX=$$3 SLOTS=$${4:-4} SLOT_ENTRIES=$${5:-96} PIPES=$${6:-1} build"; \
	$(VERILATOR) -j $(VERILATOR_JOBS) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(UNIT_OPT) \
	  +define+NBL_GF_PMAX=$$envelope -Irtl -f dv/tb/host/host.f \
	  --top-module tb_host -GLANES=$$1 -GNM=$$2 -GPMAX=$$3 -GBUILT_SLOTS=$${4:-4} -GSLOT_ENTRIES=$${5:-96} -GPIPES=$${6:-1} \
	  -Mdir $(HOST_BUILD)/obj_$* -o tb_host \
	  > $(HOST_BUILD)/$*.build.log 2>&1 \
	  || { tail -40 $(HOST_BUILD)/$*.build.log; echo "test_host: build failed"; echo "0 passed, 1 failed"; exit 1; }
	@echo "test_host: LANES-NM-GF_PMAX $* run (seed $(HOST_SEED))"
	@set -o pipefail; $(HOST_BUILD)/obj_$*/tb_host $(HOST_PLUSARGS) 2>&1 \
	  | sed -u "s/^/[$*] /" | tee $(HOST_BUILD)/$*.log
	@grep -q " 0 failed" $(HOST_BUILD)/$*.log
