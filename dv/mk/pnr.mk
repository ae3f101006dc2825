# Layout of one unit with the OpenROAD flow at both corners, outside CI

PNR_TOP ?= nbl_ctrl
PNR_LANES ?= 8
PNR_NM ?= 16
PNR_GF_PMAX ?= 6
PNR_SLOTS ?= 4
PNR_SLOT_ENTRIES ?= 96
PNR_PIPES ?= 1
PNR_PARAMS ?=
PNR_THREADS ?= 3

# Give a reduced build a folder of its own, because the flow resumes from whatever results it finds
# there and does not see a change of parameters
PNR_COMMA := ,
PNR_SPACE := $(subst ,, )
PNR_PIPES_NAME := $(if $(filter-out 1,$(PNR_PIPES)),pipes_$(PNR_PIPES))
PNR_SLOT_NAME := $(if $(filter-out 4_96,$(PNR_SLOTS)_$(PNR_SLOT_ENTRIES)),slots_$(PNR_SLOTS)_$(PNR_SLOT_ENTRIES))
PNR_BUILD_NAME := $(subst $(PNR_SPACE),_,$(strip $(subst ',,$(subst {,,$(subst },,$(subst $(PNR_COMMA),-,\
	$(PNR_LANES) $(PNR_NM) $(PNR_GF_PMAX) $(PNR_SLOT_NAME) $(PNR_PIPES_NAME) $(PNR_PARAMS)))))))
PNR_FOLDER := $(PNR_TOP)$(if $(filter-out 8_16_6,$(PNR_BUILD_NAME)),_$(PNR_BUILD_NAME))
PNR_WORK := $(abspath $(BUILD))/pnr/$(PNR_FOLDER)
PNR_LOGS := $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base

# Map the RAM wrappers to macros
PNR_SOURCES := $(filter-out rtl/nbl_ram_1p.sv rtl/nbl_ram_2p.sv,$(shell cat $(RTL_F))) \
	syn/asap7/nbl_ram_1p.sv syn/asap7/nbl_ram_2p.sv

# Give the unit its build through the configuration struct, in the environment because the flow
# quotes its command-line variables in single quotes. For the same reason the flow gets none of the
# variables of this make, or a PNR_PARAMS value with an array literal would break its commands.
PNR_CFG := '{LANES:$(PNR_LANES),NM:$(PNR_NM),GF_PMAX:$(PNR_GF_PMAX),AXI_ADDR_W:32,AXI_DATA_W:128,AXI_ID_W:4,LITE_ADDR_W:12,LITE_DATA_W:32,SLOTS:$(PNR_SLOTS),SLOT_ENTRIES:$(PNR_SLOT_ENTRIES),PIPES:$(PNR_PIPES)}

PNR_FLOW_ARGS = --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_TOP) SYN_ROOT=$(CURDIR) NBL_FLOW=pnr \
	SYN_SOURCES="$(addprefix $(CURDIR)/,$(PNR_SOURCES))" NUM_CORES=$(PNR_THREADS)

.PHONY: pnr pnr_synth pnr_check pnr_report pnr_rams

# Fail at once on a missing flow or macro
pnr_check:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v openroad > /dev/null || { echo "pnr: openroad not found"; exit 1; }
	@command -v yosys > /dev/null || { echo "pnr: yosys not found"; exit 1; }
	@for file in $$($(MAKE) $(PNR_FLOW_ARGS) print-ADDITIONAL_LEFS print-ADDITIONAL_LIBS \
	    | sed -n 's/^ADDITIONAL_L[A-Z]*: *//p'); do \
	  test -f $$file || { echo "pnr: macro view $$file missing"; exit 1; }; \
	done
	@echo "pnr: flow and macro views found"

# Field envelope of the compile, which a GF(256) build raises to 8
PNR_DEFINES := $(if $(filter 7 8,$(PNR_GF_PMAX)),VERILOG_DEFINES="-D NBL_GF_PMAX=$(PNR_GF_PMAX)")

# Run the whole flow, then read its reports
pnr: pnr_check pnr_rams
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(PNR_TOP) at LANES $(PNR_LANES), NM $(PNR_NM), GF_PMAX $(PNR_GF_PMAX), SLOTS $(PNR_SLOTS) of $(PNR_SLOT_ENTRIES) entries$(if $(PNR_PARAMS), $(PNR_PARAMS)), log in $(PNR_WORK)/flow.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp MAKEFLAGS= $(PNR_DEFINES) VERILOG_TOP_PARAMS="CFG $(PNR_CFG) $(PNR_PARAMS)" $(MAKE) $(PNR_FLOW_ARGS) finish > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_WORK)/flow.log; echo "pnr: flow failed"; exit 1; }; \
	echo "pnr: flow done after $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory pnr_report

# Synthesize only, with the flow's own step, into the folder that make pnr resumes from
pnr_synth: pnr_check
	@mkdir -p $(PNR_WORK)
	@echo "pnr_synth: $(PNR_TOP) at LANES $(PNR_LANES), NM $(PNR_NM), GF_PMAX $(PNR_GF_PMAX), SLOTS $(PNR_SLOTS) of $(PNR_SLOT_ENTRIES) entries$(if $(PNR_PARAMS), $(PNR_PARAMS)), log in $(PNR_WORK)/synth.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp MAKEFLAGS= $(PNR_DEFINES) VERILOG_TOP_PARAMS="CFG $(PNR_CFG) $(PNR_PARAMS)" $(MAKE) $(PNR_FLOW_ARGS) synth > $(PNR_WORK)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_WORK)/synth.log; echo "pnr_synth: synthesis failed"; exit 1; }; \
	echo "pnr_synth: netlist ready after $$(( $$(date +%s) - start )) s"
	@$(PYTHON) syn/pnr_report.py --synth --top $(PNR_TOP) --reports $(PNR_REPORTS) \
	  --libs "$$($(MAKE) $(PNR_FLOW_ARGS) print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: *//p')"

pnr_report:
	@$(PYTHON) syn/pnr_report.py --logs $(PNR_LOGS) --reports $(PNR_REPORTS)

PNR_RAM_SOURCES := syn/asap7/nbl_ram_1p.sv syn/asap7/nbl_ram_2p.sv \
	$(addprefix dv/tb/gate/,fakeram7_64x28.sv fakeram7_256x32.sv fakeregfile_64x64.sv fakeregfile_128x64.sv \
	tb_ram_1p_check.sv tb_ram_2p_check.sv tb_ram_macros.sv)

# Macro-mapped RAM wrappers against plain arrays, on the macro models
pnr_rams:
	@mkdir -p $(BUILD)/rams
	@echo "pnr_rams: build"
	@$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style $(PNR_RAM_SOURCES) --top-module tb_ram_macros \
	  -Mdir $(BUILD)/rams/obj -o tb_ram_macros > $(BUILD)/rams/build.log 2>&1 \
	  || { tail -20 $(BUILD)/rams/build.log; echo "pnr_rams: build failed"; exit 1; }
	@set -o pipefail; $(BUILD)/rams/obj/tb_ram_macros 2>&1 | tee $(BUILD)/rams/run.log
	@grep -qE "^1 passed, 0 failed$$" $(BUILD)/rams/run.log
