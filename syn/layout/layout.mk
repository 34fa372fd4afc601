LAYOUT_UNITS ?= enm_sbm enm_vit_core enm_transmit enm_list enm_feedback enm_ingest enm_control
LAYOUT_OUT ?= $(BUILD)/layout
LAYOUT_CORES ?= 4
LAYOUT_JOBS ?= 1
LAYOUT_CONFIG := syn/layout/config.mk
LAYOUT_NETLIST := $(SYN_OUT)/$(SYN_TOP).v
LAYOUT_TARGETS := $(addprefix layout-,$(LAYOUT_UNITS))
LAYOUT_PLATFORM := ihp-sg13g2

LAYOUT_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
LAYOUT_SLOW_LIBS := $(FLOW_HOME)/platforms/$(LAYOUT_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
	$(foreach macro,$(SYN_MACROS),$(LAYOUT_KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
LAYOUT_FAST_LIBS := $(FLOW_HOME)/platforms/$(LAYOUT_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
	$(foreach macro,$(SYN_MACROS),$(LAYOUT_KIT)/sg13g2_sram/lib/$(macro)_fast_1p32V_m55C.lib)

.PHONY: pnr layout layout-block layout-report $(LAYOUT_TARGETS)

# pnr: synthesis, every unit laid out, the summary of the flow's reports, then
# the equivalence proofs and the gate-level tests. The timing of the synthesized
# netlist is only reported here, because the routed and extracted layouts are
# timed at both corners.
pnr:
	$(MAKE) synth SYN_REPORT_ONLY=1
	-$(MAKE) -k -j$(LAYOUT_JOBS) layout
	@status=0; \
	$(MAKE) layout-block || status=1; \
	$(MAKE) layout-report || status=1; \
	$(MAKE) pnr-equiv || status=1; \
	$(MAKE) gls || status=1; \
	exit $$status

layout: $(LAYOUT_TARGETS)

$(LAYOUT_NETLIST):
	$(MAKE) synth SYN_REPORT_ONLY=1

# each unit from a clean folder, so that no report of an earlier run is left
$(LAYOUT_TARGETS): layout-%: $(LAYOUT_NETLIST)
	@mkdir -p $(LAYOUT_OUT)
	@for stage in results reports logs objects; do rm -rf $(LAYOUT_OUT)/$$stage/$(LAYOUT_PLATFORM)/$*; done
	@echo "layout of $*: $(LAYOUT_OUT)/$*.log"
	@$(LAYOUT_FLOW) DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) DESIGN_NAME=$* \
		WORK_HOME=$(abspath $(LAYOUT_OUT)) SYNTH_NETLIST_FILES=$(abspath $(LAYOUT_NETLIST)) \
		SDC_FILE=$(abspath $(SYN_SDC)) \
		NUM_CORES=$(LAYOUT_CORES) finish > $(LAYOUT_OUT)/$*.log 2>&1 \
		|| { tail -n 30 $(LAYOUT_OUT)/$*.log; echo "layout of $* failed"; exit 1; }

# layout-block: the block timed at both corners from the routed units and their
# extracted wires, the wires between units taken as ideal
layout-block:
	@mkdir -p $(LAYOUT_OUT)/block
	@rm -f $(LAYOUT_OUT)/block/block_timing.rpt
	@echo "block timing: $(LAYOUT_OUT)/block/block.log"
	@BLOCK_TOP=$(SYN_TOP) BLOCK_NETLIST=$(abspath $(LAYOUT_NETLIST)) BLOCK_OUT=$(abspath $(LAYOUT_OUT)/block) \
		BLOCK_RESULTS=$(abspath $(LAYOUT_OUT)/results/$(LAYOUT_PLATFORM)) LAYOUT_UNITS="$(LAYOUT_UNITS)" \
		SDC_FILE=$(abspath $(SYN_SDC)) CORNERS="slow fast" \
		SLOW_LIB_FILES="$(LAYOUT_SLOW_LIBS)" FAST_LIB_FILES="$(LAYOUT_FAST_LIBS)" \
		$(call LAYOUT_TCL,$(LAYOUT_CORES)) syn/layout/block_sta.tcl > $(LAYOUT_OUT)/block/block.log 2>&1 \
		|| { tail -n 20 $(LAYOUT_OUT)/block/block.log; exit 1; }

# LAYOUT_MACROS lists UNIT=COUNT for the units whose SRAM macros are checked by count
LAYOUT_MACROS ?=

layout-report:
	$(PYTHON) scripts/layout_report.py --reports $(LAYOUT_OUT)/reports/$(LAYOUT_PLATFORM) \
		--block $(LAYOUT_OUT)/block/block_timing.rpt $(addprefix --macros ,$(LAYOUT_MACROS)) $(LAYOUT_UNITS)
