# OpenROAD flow configuration for one unit or the top
export PLATFORM = asap7
export DESIGN_NAME ?= nbl_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYN_SOURCES)
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export SKIP_LAST_GASP = 1

# Repair hold to 20 ps above zero. The last repair sees global-route parasitics, and detailed routing of the
# nbl_ratemat clock net to its RAM macros later took 5.4 ps of hold at BC from a path repaired to zero.
export HOLD_SLACK_MARGIN = 20

# nbl_app is 48 register-file macros and few cells. At 40 % the macros filled 65 % of the core with
# their halos, and detailed placement found no site for 98 cells, tie cells and buffers at the
# macro pins between the packed macros, so this unit gets a larger core. There the automatic placer spread the
# macros along the core boundary and their clock tree skewed by 360 ps, which became hold at every macro input, so
# syn/app_macros.tcl places them as an array in the middle.
ifeq ($(DESIGN_NAME),nbl_app)
export CORE_UTILIZATION = 25
export MACRO_PLACEMENT_TCL = $(SYN_ROOT)/syn/app_macros.tcl
endif

# Field envelope of the compile, 7 or 8 in a GF(256) build
NBL_WIDE_FIELD := $(filter NBL_GF_PMAX=7 NBL_GF_PMAX=8,$(VERILOG_DEFINES))

# The GF(256) words stack the 112 macros of nbl_app in 8 tiers, every macro with its clock pins at its top edge.
# After clock tree synthesis and its legalization the macro clocks spread from 335 to 772 ps at WC, hold reached
# -106.6 ps at a macro's wdata_in, and hold repair stopped at the flow's buffer limit after 10,051 buffers. Every
# odd tier is therefore flipped, so that the clock pins of two tiers face each other across the tier gap. On the
# same placement this left -27.7 ps of hold and a ninth of the summed shortfall to 20 ps at BC.
ifneq ($(NBL_WIDE_FIELD),)
ifeq ($(DESIGN_NAME),nbl_app)
export NBL_APP_FACE_TIERS = 1
endif
endif

# At the GF(256) build, detailed routing of nbl_symllr had 2,140 violations left in its third pass at a placement
# density of 0.5, and neither it nor nbl_ctrl had finished routing when they were stopped. Their cells are spread
# further at the same core size, so that the router has more free tracks around the wide selects and the memory
# of detailed routing does not grow with the core.
ifneq ($(NBL_WIDE_FIELD),)
ifneq ($(filter nbl_symllr nbl_ctrl,$(DESIGN_NAME)),)
export PLACE_DENSITY = 0.45
endif
endif

# nbl_perm has about 3,180 ports at its layout build. At 40 % they would take 80 % of the pin slots of the core,
# against 23 % for nbl_ctrl, so this unit gets a larger core, where they take about 69 %.
ifeq ($(DESIGN_NAME),nbl_perm)
export CORE_UTILIZATION = 30
endif

# RAM macros for layout, where the wrappers of syn/asap7 replace the behavioural ones
ifeq ($(NBL_FLOW),pnr)
NBL_MACROS = fakeram7_64x28 fakeram7_256x32 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(NBL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NBL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export POST_FINAL_REPORT_TCL = $(SYN_ROOT)/syn/corners.tcl
endif
