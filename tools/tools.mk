# Tool commands of the flow. Every recipe outside this file names the step
# (simulation, synthesis, equivalence, layout) and takes its command from here.

SIMULATOR := poppy
SYNTHESIS := gatesyn

# simulation of one test: {filelist} {top} {seed} {plusargs} {extra} are filled in by the runner
SIM_CMD := poppy sim -F {filelist} {extra} --top {top} --seed {seed} -initreg random:{seed} --stop-after-errors 100 {plusargs}

# netlist and design-rule reading of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top enm_harq_top --rules chip --no-latches --portable \
	--ours $(MACRO_MODELS_CAT) -F rtl/enm_harq.f

ELAB_FE_CMD = gatesyn lint --top enm_fe_top --rules chip --no-latches --portable \
	--ours $(MACRO_MODELS_CAT) -F rtl/enm_fe.f

tool-versions:
	@poppy --version
	@gatesyn --version
	@eqcheck --version 2>/dev/null || true
	@laypnr -version 2>/dev/null || true

tools-check:
	@for tool in poppy gatesyn verilator slang verible-verilog-format; do \
		command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

ELAB_BF_CMD = gatesyn lint --top enm_bf_top --rules chip --no-latches --portable \
	--ours $(MACRO_MODELS_CAT) -F rtl/enm_bf.f
