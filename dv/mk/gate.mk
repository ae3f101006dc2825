# Gate-level simulation of the synthesized top, outside CI

# GATE_PIPES=2 takes the netlist of make synth SYN_PIPES=2 and builds the testbench for it, and
# GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8 does the same for the reduced GF(256) build of make synth
# SYN_LANES=2 SYN_NM=24 SYN_GF_PMAX=8
GATE_PIPES ?= 1
GATE_LANES ?= 8
GATE_NM ?= 16
GATE_GF_PMAX ?= 6
GATE_BUILD := $(filter-out 8-16-6,$(GATE_LANES)-$(GATE_NM)-$(GATE_GF_PMAX))
GATE_SUFFIX := $(if $(filter-out 1,$(GATE_PIPES)),_pipes_$(GATE_PIPES))$(if $(GATE_BUILD),_$(subst -,_,$(GATE_BUILD)))
GATE_WORK := $(BUILD)/gate$(GATE_SUFFIX)
GATE_SYN := $(BUILD)/syn/nbl_top$(GATE_SUFFIX)
GATE_NETLIST ?= $(GATE_SYN)/results/asap7/nbl_top/base/1_2_yosys.v
GATE_RAM_LIST ?= $(GATE_SYN)/objects/asap7/nbl_top/base/rams.json
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))

# Verilator runs the platform's flop models out of order: an asynchronous-reset flop passes its input
# through within one clock edge, as a chain of three such flops shows, and the netlist of nbl_host
# failed its unit test with those models. gate_test therefore takes the flops from nbl_gate_flops.v,
# written from their Liberty functions, and only the combinational models from the platform.
GATE_COMBINATIONAL = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS))
GATE_MODELS := dv/tb/gate/nbl_gate_ram_1p.sv dv/tb/gate/nbl_gate_ram_2p.sv
GATE_TIMEOUT ?= 14400
GATE_JOBS ?= 3

# Every block verilation reads the whole netlist (4 to 5.5 GB each on the reduced GF(256) build)
GATE_VERILATE_JOBS ?= $(GATE_JOBS)

# Parameters and field envelope of the build, for the netlist testbench, the RTL run and the port fields
GATE_ENVELOPE := $(if $(filter 7 8,$(GATE_GF_PMAX)),$(GATE_GF_PMAX),6)
GATE_DEFINES := $(if $(filter-out 6,$(GATE_ENVELOPE)),+define+NBL_GF_PMAX=$(GATE_ENVELOPE))
GATE_PARAMS := -GPIPES=$(GATE_PIPES) $(if $(GATE_BUILD),-GLANES=$(GATE_LANES) -GNM=$(GATE_NM) -GPMAX=$(GATE_GF_PMAX)) \
	$(GATE_DEFINES)

# Unit delays and timing checks are off, so the cells act as zero-delay logic
GATE_VFLAGS := --cc --exe --main --timing --timescale 1ns/1ps --build-jobs $(GATE_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	-Wno-MULTIDRIVEN -Irtl -Idv/tb/top -Idv/tb/gate -DNBL_GATE -DNBL_GATE_NETLIST --x-assign unique --x-initial unique -CFLAGS -O0 \
	$(GATE_PARAMS)

.PHONY: gatesim gate_check gate_reset gate_test gate_rtl

gatesim: gate_reset gate_test

# Fail at once on a missing netlist, RAM list, cell model or simulator
gate_check:
	@test -f $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing, run make synth first"; exit 1; }
	@test -f $(GATE_RAM_LIST) || { echo "gate: RAM list $(GATE_RAM_LIST) missing"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test $(words $(GATE_COMBINATIONAL)) -eq 4 || { echo "gate: four combinational cell model files expected"; exit 1; }
	@command -v iverilog > /dev/null || { echo "gate: iverilog not found"; exit 1; }
	@command -v $(VERILATOR) > /dev/null || { echo "gate: verilator not found"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST), $(words $(GATE_CELLS)) cell model files, build $(GATE_LANES)-$(GATE_NM)-$(GATE_GF_PMAX), PIPES $(GATE_PIPES)"

# Shells that put the RAM models under the black-boxed wrappers
$(GATE_WORK)/rams.sv: $(GATE_RAM_LIST) dv/tb/gate/gate_rams.py
	@mkdir -p $(GATE_WORK)
	@$(PYTHON) dv/tb/gate/gate_rams.py $< $@

# Port widths and control bits from the package, for the Icarus testbench
$(GATE_WORK)/gate_fields.svh: dv/tb/gate/gate_fields.sv rtl/nbl_pkg.sv
	@mkdir -p $(GATE_WORK)
	@$(VERILATOR) --binary -Wno-fatal $(GATE_DEFINES) rtl/nbl_pkg.sv $< --top-module gate_fields -Mdir $(GATE_WORK)/obj_fields \
	  -o gate_fields > $(GATE_WORK)/fields.build.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/fields.build.log; echo "gate: field build failed"; exit 1; }
	@$(GATE_WORK)/obj_fields/gate_fields | grep '^localparam' > $@
	@test $$(wc -l < $@) -eq 6 || { echo "gate: port fields not written"; rm -f $@; exit 1; }

# Reset from unknown state in Icarus
gate_reset: gate_check $(GATE_WORK)/rams.sv $(GATE_WORK)/gate_fields.svh
	@echo "gate_reset: iverilog build"
	@iverilog -g2012 -DSYNTHESIS -I$(GATE_WORK) -s tb_gate_reset -o $(GATE_WORK)/reset.vvp \
	  dv/tb/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_WORK)/rams.sv $(GATE_MODELS) $(GATE_CELLS) \
	  > $(GATE_WORK)/reset.build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_WORK)/reset.build.log | tail -20; echo "gate_reset: build failed"; exit 1; }
	@echo "gate_reset: run"
	@set -o pipefail; vvp -n $(GATE_WORK)/reset.vvp 2>&1 | tee $(GATE_WORK)/reset.log
	@grep -q "^gate_reset: passed$$" $(GATE_WORK)/reset.log

# Give every unit module a plain name and verilate it as a block of its own. Verilated whole, the
# netlist had not written any C++ after 61 minutes.
$(GATE_WORK)/blocks.v $(GATE_WORK)/blocks.vlt: $(GATE_NETLIST) dv/tb/gate/gate_blocks.py
	@mkdir -p $(GATE_WORK)
	@$(PYTHON) dv/tb/gate/gate_blocks.py $< --out $(GATE_WORK)/blocks.v --config $(GATE_WORK)/blocks.vlt

# One top-level test on the netlist in Verilator, built in three steps. The first run writes only the
# plan of the hierarchical blocks (MAKE=true stands in for the make it would start) and exits, so its
# memory is free before the blocks are verilated. Verilator's own build is avoided because a parallel
# make verilates each block twice, and a late wrapper then makes the top-level run re-enter make
# without end.
GATE_OBJ = $(GATE_WORK)/obj
GATE_BUILD_LOG = $(GATE_WORK)/test.build.log

gate_test: gate_check $(GATE_WORK)/rams.sv $(GATE_WORK)/blocks.v top_cases
	@echo "gate_test: verilator block plan, log in $(GATE_BUILD_LOG)"
	@rm -rf $(GATE_OBJ)
	@MAKE=true $(VERILATOR) $(GATE_VFLAGS) --hierarchical $(GATE_WORK)/blocks.vlt rtl/nbl_pkg.sv $(TOPTB_BFM) \
	  dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv $(GATE_WORK)/blocks.v $(GATE_WORK)/rams.sv $(GATE_MODELS) \
	  $(GATE_COMBINATIONAL) dv/tb/gate/nbl_gate_flops.v --top-module tb_top -Mdir $(GATE_OBJ) -o tb_gate \
	  > $(GATE_BUILD_LOG) 2>&1 && test -f $(GATE_OBJ)/Vtb_top_hier.mk \
	  || { tail -30 $(GATE_BUILD_LOG); echo "gate_test: block plan failed"; exit 1; }
	@echo "gate_test: verilate $$(grep -c hier_block $(GATE_WORK)/blocks.vlt) blocks and the testbench, $(GATE_VERILATE_JOBS) at a time"
	@$(MAKE) --no-print-directory -C $(GATE_OBJ) -f Vtb_top_hier.mk -j $(GATE_VERILATE_JOBS) hier_verilation \
	  >> $(GATE_BUILD_LOG) 2>&1 \
	  || { tail -30 $(GATE_BUILD_LOG); echo "gate_test: verilation failed"; exit 1; }
	@echo "gate_test: compile, $(GATE_JOBS) jobs"
	@$(MAKE) --no-print-directory -C $(GATE_OBJ) -f Vtb_top.mk -j $(GATE_JOBS) >> $(GATE_BUILD_LOG) 2>&1 \
	  || { tail -30 $(GATE_BUILD_LOG); echo "gate_test: compile failed"; exit 1; }
	@echo "gate_test: run"
	@set -o pipefail; timeout $(GATE_TIMEOUT) $(GATE_OBJ)/tb_gate +TEST=gate +SEED=$(TOPTB_SEED) \
	  +CASES=$(TOPTB_CASES) +WORK=$(TOPTB_BUILD)/cases +verilator+seed+$(TOPTB_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(GATE_WORK)/test.log
	@grep -qE "^[0-9]+ passed, 0 failed$$" $(GATE_WORK)/test.log
	@$(MAKE) --no-print-directory gate_rtl
	@$(PYTHON) dv/tb/gate/gate_compare.py $(GATE_WORK)/test.log $(GATE_WORK)/rtl.log

# The test of gate_test on the RTL with the same build defines, seed and cases, for the comparison
gate_rtl: top_cases
	@mkdir -p $(GATE_WORK)
	@echo "gate_rtl: verilator build, log in $(GATE_WORK)/rtl.build.log"
	@rm -rf $(GATE_WORK)/obj_rtl
	@{ $(VERILATOR) $(TOPTB_VFLAGS) $(TOPTB_SPLIT) -Idv/tb/gate -DNBL_GATE $(GATE_PARAMS) -f $(RTL_F) $(TOPTB_BFM) \
	    dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv --top-module tb_top -Mdir $(GATE_WORK)/obj_rtl -o tb_rtl \
	  && dv/tb/top/tb_compile.sh $(GATE_WORK)/obj_rtl Vtb_top $(TOPTB_OPT) $(TOPTB_JOBS); } \
	  > $(GATE_WORK)/rtl.build.log 2>&1 \
	  || { tail -30 $(GATE_WORK)/rtl.build.log; echo "gate_rtl: build failed"; exit 1; }
	@echo "gate_rtl: run"
	@set -o pipefail; $(GATE_WORK)/obj_rtl/tb_rtl +TEST=gate +SEED=$(TOPTB_SEED) \
	  +CASES=$(TOPTB_CASES) +WORK=$(TOPTB_BUILD)/cases +verilator+seed+$(TOPTB_SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(GATE_WORK)/rtl_coverage.dat 2>&1 | tee $(GATE_WORK)/rtl.log
	@grep -qE "^[0-9]+ passed, 0 failed$$" $(GATE_WORK)/rtl.log
