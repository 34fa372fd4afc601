export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= enm_sbm
export DESIGN_NICKNAME = $(DESIGN_NAME)

LAYOUT_HOME := $(dir $(DESIGN_CONFIG))
SRAM_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# netlist of the whole block from synthesis, one unit module taken as the design
export SYNTH_NETLIST_FILES ?= $(LAYOUT_HOME)../../build/synth/enm_harq_top.v
export SDC_FILE = $(LAYOUT_HOME)../enm_harq.sdc

# every macro that the ram tile can place
SRAM_MACROS := $(sort $(shell grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(LAYOUT_HOME)../../rtl/common/enm_sram_tile.sv))

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_fast_1p32V_m55C.lib)

export CORNERS = slow fast

# power grid with the macro stripes
export PDN_TCL = $(LAYOUT_HOME)pdn.tcl

# hooks: reset untimed in the floorplan, summary after the final report
export PRE_FLOORPLAN_TCL = $(LAYOUT_HOME)floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_HOME)floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)final_post.tcl

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# unit sizes: the macro units get a fixed die, the others a utilization
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 30 30

ifeq ($(DESIGN_NAME),enm_sbm)
  export DIE_AREA = 0 0 2300 2200
  export CORE_AREA = 20 20 2280 2180
else ifeq ($(DESIGN_NAME),enm_vit_core)
  export DIE_AREA = 0 0 1700 1600
  export CORE_AREA = 20 20 1680 1580
else ifeq ($(DESIGN_NAME),enm_transmit)
  export DIE_AREA = 0 0 1150 1100
  export CORE_AREA = 20 20 1130 1080
else ifeq ($(DESIGN_NAME),enm_ingest)
  export DIE_AREA = 0 0 800 700
  export CORE_AREA = 20 20 780 680
else ifeq ($(DESIGN_NAME),enm_control)
  export CORE_UTILIZATION = 35
else ifeq ($(DESIGN_NAME),enm_fe_ring)
  export DIE_AREA = 0 0 1900 1100
  export CORE_AREA = 20 20 1880 1080
else ifeq ($(DESIGN_NAME),enm_fe_corr)
  export DIE_AREA = 0 0 900 850
  export CORE_AREA = 20 20 880 830
else
  export CORE_UTILIZATION = 45
endif
