export DESIGN_NAME = imb_top
export DESIGN_NICKNAME = imb_layout
export PLATFORM = ihp-sg13g2

LAYOUT_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# netlist of the layout build from synthesis
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of the layout build)
endif
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_DIR)/../imb_top.sdc

# sram macros of the LLR and support tables
SRAM_NAME = RM_IHPSG13_1P_64x64_c2_bm_bist
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_NAME).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_NAME).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_NAME)_fast_1p32V_m55C.lib

# standard-cell timing from the kit, the same files as synthesis and the equivalence check
# read, in place of the older copies that come with the flow's platform
CELL_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
export SLOW_LIB_FILES = $(CELL_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib $(ADDITIONAL_SLOW_LIBS)
export FAST_LIB_FILES = $(CELL_LIB_DIR)/sg13g2_stdcell_fast_1p32V_m40C.lib $(ADDITIONAL_FAST_LIBS)
export TYP_LIB_FILES = $(CELL_LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib $(ADDITIONAL_TYP_LIBS)

# sign-off corners, 1.08 V at 125 C and 1.32 V at -40 C
export CORNERS = slow fast

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macros.tcl
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl

# the reset is buffered only by repair_design after global placement; write_sdc keeps the
# setting, so it is set back before the floorplan's constraints are written for later steps
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/data_pins_only.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/time_all_pins.tcl
export PRE_GLOBAL_PLACE_TCL = $(LAYOUT_DIR)/data_pins_only.tcl
export POST_GLOBAL_PLACE_TCL = $(LAYOUT_DIR)/time_all_pins.tcl

# per-corner slack and wiring faults for the sign-off check
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_slack.tcl

# repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2

export NUM_CORES ?= 5
