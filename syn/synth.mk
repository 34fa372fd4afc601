# design and constraints

SYN_TOP ?= enm_harq_top
SYN_FILELIST ?= rtl/enm_harq.f
SYN_SDC ?= syn/enm_harq.sdc
SYN_OUT ?= $(BUILD)/synth
SYN_UNITS ?= enm_ingest enm_sbm enm_vit_core enm_list enm_feedback enm_transmit enm_control
SYN_EFFORT ?= medium
SYN_THREADS ?= $(JOBS)
SYN_REPORT_ONLY ?= 0

# Synthesis builds for 85% of the period. The netlist then meets the clock also
# under the pessimistic wire loads of its own timing report, and layout keeps room
# for repair. The clock itself stays at 10.417 ns.
SYN_PERIOD_SHARE ?= 0.85

SYN_KIT ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_CORNER ?= slow_1p08V_125C

# every macro that the ram tile can place
SYN_MACROS := $(sort $(shell grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/common/enm_sram_tile.sv))

# cell library first, macros last
SYN_LIBS ?= $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYN_CORNER).lib \
	$(foreach macro,$(SYN_MACROS),$(SYN_KIT)/sg13g2_sram/lib/$(macro)_$(SYN_CORNER).lib)
SYN_LEFS ?= $(SYN_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef \
	$(SYN_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
	$(foreach macro,$(SYN_MACROS),$(SYN_KIT)/sg13g2_sram/lef/$(macro).lef)

# cells that the layout flow leaves out on this kit
SYN_DONT_USE ?= sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

export SYN_TOP SYN_FILELIST SYN_SDC SYN_OUT SYN_UNITS SYN_EFFORT SYN_THREADS SYN_REPORT_ONLY SYN_PERIOD_SHARE
export SYN_LIBS SYN_LEFS SYN_DONT_USE
