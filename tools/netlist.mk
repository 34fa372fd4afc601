EQUIVALENCE := eqcheck

NETLIST_OUT ?= $(BUILD)/netlist
NETLIST_THREADS ?= 4
EQ_BUDGET ?= 3600

# the reference proof compares the designs from the end of a reset held this long
EQ_RESET ?= rst_n=0
EQ_RESET_CYCLES ?= 2

# the synthesized netlist that layout takes, and the routed netlist of each unit
EQ_NETLIST ?= $(SYN_OUT)/$(SYN_TOP).v
EQ_UNITS ?= $(LAYOUT_UNITS)
EQ_ROUTED_DIR ?= $(LAYOUT_OUT)/results/$(LAYOUT_PLATFORM)
EQ_ROUTED = $(EQ_ROUTED_DIR)/$(1)/base/6_final.v

EQ_REF := $(NETLIST_OUT)/ref/ref.v
EQ_STAGES := $(NETLIST_OUT)/synth/stages

# registers start from x: no -initreg, and the kit's cell models without timing
GLS_NETLIST ?= $(EQ_NETLIST)
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CMD := poppy sim -F {filelist} {extra} --top {top} --seed {seed} --timescale 1ps/1ps -nospecify {plusargs}

# the probe fails in every cycle after reset, so a long test can stop after this many errors
GLS_PROBE_ERRORS ?=
GLS_PROBE_CMD = poppy sim -F {filelist} {extra} --top {top} --seed {seed} --timescale 1ps/1ps -nospecify \
	$(if $(GLS_PROBE_ERRORS),--stop-after-errors $(GLS_PROBE_ERRORS) ){plusargs}
GLS_EXTRA = -v $(abspath $(1)) -v $(GLS_CELLS)/sg13g2_stdcell.v -v $(GLS_CELLS)/sg13g2_udp.v
GLS_JOBS ?= 2

# the testbench and lists of the block, and the run and messages that the probe must fail with
GLS_LIST ?= dv/gls/gls.list
GLS_PROBE_LIST ?= dv/gls/probe.list
GLS_FILELIST ?= dv/gls/enm_gls.f
GLS_TB_TOP ?= enm_tb_top
GLS_PREPARE ?=
GLS_PROBE_REGISTER ?= irq_q
GLS_PROBE_RUN ?= smoke_1
GLS_PROBE_MESSAGES ?= unknown handshake output|unknown control output after reset

.PHONY: pnr-equiv equiv-ref equiv-stages gls gls-tests gls-probe

# pnr-equiv: the RTL against the synthesized netlist, then each routed unit against its synthesized module
pnr-equiv: equiv-ref equiv-stages
	$(PYTHON) tools/equiv.py --checker $(EQUIVALENCE) --ref $(EQ_REF) --top $(SYN_TOP) $(addprefix --lib ,$(SYN_LIBS)) \
		--hints $(EQ_STAGES) --synth $(EQ_NETLIST) --reset $(EQ_RESET) --reset-cycles $(EQ_RESET_CYCLES) \
		$(foreach unit,$(EQ_UNITS),--routed $(unit)=$(call EQ_ROUTED,$(unit))) \
		--out $(NETLIST_OUT)/equiv --threads $(NETLIST_THREADS) --budget $(EQ_BUDGET)

equiv-ref:
	@mkdir -p $(dir $(EQ_REF))
	$(SYNTHESIS) ref --top $(SYN_TOP) $(addprefix --lib ,$(SYN_LIBS)) --threads $(NETLIST_THREADS) \
		--findings $(dir $(EQ_REF))findings.txt -o $(EQ_REF) -F $(SYN_FILELIST) \
		> $(dir $(EQ_REF))ref.log 2>&1 || { cat $(dir $(EQ_REF))ref.log; exit 1; }

# a second synthesis run for the checker's hints, which guide its search and are not trusted
equiv-stages:
	@rm -rf $(EQ_STAGES) && mkdir -p $(EQ_STAGES)
	SYN_OUT=$(NETLIST_OUT)/synth SYN_STAGES=$(abspath $(EQ_STAGES)) SYN_THREADS=$(NETLIST_THREADS) \
		SYN_REPORT_ONLY=1 $(SYNTHESIS) tools/equiv_synth.tcl > $(NETLIST_OUT)/synth/synth.log 2>&1 \
		|| { tail -n 20 $(NETLIST_OUT)/synth/synth.log; exit 1; }

# gls: the gate-level tests from x, then the probe that an x at a port is caught
gls: gls-tests gls-probe

gls-tests:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST)"; exit 1; }
	$(PYTHON) scripts/run_tests.py --list $(GLS_LIST) --filelist $(GLS_FILELIST) --top $(GLS_TB_TOP) \
		--build $(NETLIST_OUT)/gls --jobs $(GLS_JOBS) --timeout 3600 --sim-cmd '$(GLS_CMD)' \
		--extra "$(call GLS_EXTRA,$(GLS_NETLIST))" --prepare '$(GLS_PREPARE)'

gls-probe:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(NETLIST_OUT)/gls-probe
	$(PYTHON) scripts/netlist_probe.py --netlist $(GLS_NETLIST) --register $(GLS_PROBE_REGISTER) \
		--out $(NETLIST_OUT)/gls-probe/probe.v
	@if $(PYTHON) scripts/run_tests.py --list $(GLS_PROBE_LIST) --filelist $(GLS_FILELIST) --top $(GLS_TB_TOP) \
		--build $(NETLIST_OUT)/gls-probe --jobs 1 --timeout 3600 --sim-cmd '$(GLS_PROBE_CMD)' \
		--extra "$(call GLS_EXTRA,$(NETLIST_OUT)/gls-probe/probe.v)" --prepare '$(GLS_PREPARE)'; then \
		echo "x probe: $(GLS_PROBE_REGISTER) held at x went unseen"; exit 1; fi
	@log=$(NETLIST_OUT)/gls-probe/$(GLS_PROBE_RUN)/sim.log; messages='$(GLS_PROBE_MESSAGES)'; IFS='|'; \
	for message in $$messages; do \
		grep -q "$$message" $$log || { echo "x probe: the run failed, but not with '$$message' ($$log)"; exit 1; }; \
	done; \
	echo "x probe: $(GLS_PROBE_REGISTER) held at x fails every check of unknown outputs"
