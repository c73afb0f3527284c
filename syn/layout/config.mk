# UNIT
# UNIT names the module laid out, and SYNTH_NETLIST_FILES its synthesized netlist.
LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_DIR)constraints.sdc

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# FLOORPLAN
# The power ring needs the 20 um margin and a core of at least 100 um.
export CORE_MARGIN = 20
export PDN_TCL = $(LAYOUT_DIR)pdn.tcl
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)reset_paths_off.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)reset_paths_on.tcl

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_512X64 = RM_IHPSG13_1P_512x64_c2_bm_bist
SRAM_1024X16 = RM_IHPSG13_1P_1024x16_c2_bm_bist
SRAM_1024X64 = RM_IHPSG13_1P_1024x64_c2_bm_bist
SRAM_256X64 = RM_IHPSG13_1P_256x64_c2_bm_bist

define use_sram
export ADDITIONAL_LEFS += $(SRAM_DIR)/lef/$(1).lef
export ADDITIONAL_GDS += $(SRAM_DIR)/gds/$(1).gds
export ADDITIONAL_SLOW_LIBS += $(SRAM_DIR)/lib/$(1)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS += $(SRAM_DIR)/lib/$(1)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS += $(SRAM_DIR)/lib/$(1)_typ_1p20V_25C.lib
endef

# AREA PER UNIT
# Units with macros get a fixed die. The ring's macros and the cluster engine's are 784 um wide,
# 864 um with the placement halo.
ifeq ($(UNIT),fv_ring_manager)
  $(eval $(call use_sram,$(SRAM_512X64)))
  export DIE_AREA = 0 0 1000 720
  export CORE_AREA = 20 20 980 700
else ifeq ($(UNIT),fv_quadrant_collector)
  $(eval $(call use_sram,$(SRAM_1024X16)))
  export DIE_AREA = 0 0 640 640
  export CORE_AREA = 20 20 620 620
else ifeq ($(UNIT),fv_event_store)
  $(eval $(call use_sram,$(SRAM_1024X64)))
  export DIE_AREA = 0 0 1100 1100
  export CORE_AREA = 20 20 1080 1080
else ifeq ($(UNIT),fv_coefficient_table)
  $(eval $(call use_sram,$(SRAM_256X64)))
  export DIE_AREA = 0 0 960 440
  export CORE_AREA = 20 20 940 420
else ifeq ($(UNIT),fv_column_readout)
  # Its 11,148 port bits need every track along the core edge, not every second one.
  export CORE_UTILIZATION = 45
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
  export CORE_UTILIZATION = 45
endif
export PLACE_DENSITY = 0.60

# REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)unit_checks.tcl
