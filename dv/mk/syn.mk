# Synthesis and static timing at the ASAP7 slow corner, outside CI

SYN_TOP ?= nbl_top
SYN_PIPES ?= 1
SYN_LANES ?= 8
SYN_NM ?= 16
SYN_GF_PMAX ?= 6
SYN_DEFAULT_BUILD := $(and $(filter 1,$(SYN_PIPES)),$(filter 8,$(SYN_LANES)),$(filter 16,$(SYN_NM)),$(filter 6,$(SYN_GF_PMAX)))
SYN_BUILD_NAME := $(if $(filter-out 1,$(SYN_PIPES)),_pipes_$(SYN_PIPES))$(if $(filter-out 8-16-6,$(SYN_LANES)-$(SYN_NM)-$(SYN_GF_PMAX)),_$(SYN_LANES)_$(SYN_NM)_$(SYN_GF_PMAX))
SYN_WORK := $(abspath $(BUILD))/syn/$(SYN_TOP)$(SYN_BUILD_NAME)
SYN_RESULTS := $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_OBJECTS := $(SYN_WORK)/objects/asap7/$(SYN_TOP)/base
SYN_REPORTS := $(SYN_WORK)/timing
SYN_NETLIST := $(SYN_RESULTS)/1_2_yosys.v

# Unit instances reported on their own, all lanes of a unit together
SYN_UNITS_nbl_top := u_host u_dma u_ratemat u_enc u_symllr u_out gen_core[*].u_core/u_code \
	gen_core[*].u_core/u_ctrl gen_core[*].u_core/u_app gen_core[*].u_core/u_perm \
	gen_core[*].u_core/gen_lane[*].u_vnu gen_core[*].u_core/gen_lane[*].u_cnu
SYN_UNITS_nbl_core := u_code u_ctrl u_app u_perm gen_lane[*].u_vnu gen_lane[*].u_cnu
SYN_UNITS_nbl_vnu := u_front u_recover u_sum_minimum u_select u_pack
SYN_UNITS ?= $(SYN_UNITS_$(SYN_TOP))

SYN_FLOW_ARGS = --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(SYN_TOP) SYN_ROOT=$(CURDIR) \
	SYN_SOURCES="$(addprefix $(CURDIR)/,$(shell cat $(RTL_F)))" \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/rams.tcl

# Give a build other than the default its configuration, in the environment as make pnr does, and the field
# envelope of its compile (SYN_GF_PMAX=8 SYN_NM=24 is the GF(256) build)
SYN_CFG := '{LANES:$(SYN_LANES),NM:$(SYN_NM),GF_PMAX:$(SYN_GF_PMAX),AXI_ADDR_W:32,AXI_DATA_W:128,AXI_ID_W:4,LITE_ADDR_W:12,LITE_DATA_W:32,SLOTS:4,SLOT_ENTRIES:96,PIPES:$(SYN_PIPES)}
SYN_ENVELOPE := $(if $(filter 7 8,$(SYN_GF_PMAX)),$(SYN_GF_PMAX),6)
SYN_ENV := $(if $(SYN_DEFAULT_BUILD),,VERILOG_TOP_PARAMS="CFG $(SYN_CFG)") \
	$(if $(filter-out 6,$(SYN_ENVELOPE)),VERILOG_DEFINES="-D NBL_GF_PMAX=$(SYN_ENVELOPE)")

# One variable of the flow's configuration
SYN_FLOW_VARIABLE = $$($(MAKE) $(SYN_FLOW_ARGS) print-$(1) | sed -n 's/^$(1): *//p')

.PHONY: synth synth_check

# Fail at once on a missing flow, library or tool
synth_check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f $(FLOW_HOME)/platforms/asap7/config.mk \
	  || { echo "synth: no asap7 platform under FLOW_HOME"; exit 1; }
	@command -v yosys > /dev/null || { echo "synth: yosys not found"; exit 1; }
	@command -v openroad > /dev/null || { echo "synth: openroad not found"; exit 1; }
	@libs="$(call SYN_FLOW_VARIABLE,LIB_FILES)"; \
	[ -n "$$libs" ] || { echo "synth: the flow names no libraries"; exit 1; }; \
	for lib in $$libs; do \
	  case $$lib in *_SS_*) ;; *) echo "synth: $$lib is not a slow-corner library"; exit 1;; esac; \
	  test -f $$lib || { echo "synth: library $$lib missing"; exit 1; }; \
	done; \
	echo "synth: $$(echo $$libs | wc -w) slow-corner libraries found"

# Synthesize with the flow's own Yosys step, then build the reset trees and time in OpenROAD
synth: synth_check
	@mkdir -p $(SYN_REPORTS)
	@echo "synth: yosys on $(SYN_TOP), log in $(SYN_WORK)/logs"
	@rm -f $(SYN_REPORTS)/*
	@start=$$(date +%s); \
	$(SYN_ENV) $(MAKE) $(SYN_FLOW_ARGS) $(SYN_NETLIST) > $(SYN_WORK)/flow.log 2>&1 \
	  || { tail -n 20 $(SYN_WORK)/flow.log; echo "synth: yosys failed"; exit 1; }; \
	echo "synth: netlist ready after $$(( $$(date +%s) - start )) s"
	@test -f $(SYN_OBJECTS)/rams.json || { echo "synth: RAM port list missing"; exit 1; }
	@$(PYTHON) syn/ram_lib.py $(SYN_OBJECTS)/rams.json $(SYN_REPORTS)/rams.lib $(SYN_REPORTS)/rams.lef | tail -n 1
	@echo "synth: cell statistics"
	@SYN_NETLIST=$(SYN_NETLIST) SYN_TOP=$(SYN_TOP) SYN_REPORTS=$(SYN_REPORTS) \
	  SYN_LIBS="$(call SYN_FLOW_VARIABLE,LIB_FILES)" \
	  TMPDIR=/tmp yosys -q -l $(SYN_REPORTS)/stat.log -c syn/stat.tcl
	@echo "synth: reset trees and timing at the slow corner in OpenROAD, log in $(SYN_REPORTS)/timing.log"
	@set -o pipefail; start=$$(date +%s); \
	SYN_NETLIST=$(SYN_NETLIST) SYN_TOP=$(SYN_TOP) SYN_REPORTS=$(SYN_REPORTS) \
	  SYN_UNITS="$(SYN_UNITS)" SYN_SDC=$(CURDIR)/syn/constraint.sdc \
	  SYN_LIBS="$(call SYN_FLOW_VARIABLE,LIB_FILES)" \
	  SYN_TECH_LEF="$(call SYN_FLOW_VARIABLE,TECH_LEF)" SYN_CELL_LEF="$(call SYN_FLOW_VARIABLE,SC_LEF)" \
	  SYN_DONT_USE="$(call SYN_FLOW_VARIABLE,DONT_USE_CELLS)" \
	  SYN_BUFFER="$(call SYN_FLOW_VARIABLE,MIN_BUF_CELL_AND_PORTS)" \
	  openroad -no_init -no_splash -exit syn/timing.tcl 2>&1 | tee $(SYN_REPORTS)/timing.log | grep --line-buffered "^timing: " \
	  || { tail -n 20 $(SYN_REPORTS)/timing.log; echo "synth: timing failed"; exit 1; }; \
	echo "synth: timing done after $$(( $$(date +%s) - start )) s"
	@$(PYTHON) syn/report.py --top $(SYN_TOP) --reports $(SYN_REPORTS)
