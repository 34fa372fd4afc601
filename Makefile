BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_LIST := rtl/enm_harq.f
FE_RTL_LIST := rtl/enm_fe.f
TB_LIST := dv/tb/enm_tb.f
MACRO_MODELS := $(sort $(wildcard dv/macro_models/*.sv))
MACRO_MODELS_CAT := $(BUILD)/elab/macro_models.sv
LINT_SRCS := -F $(RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
FE_LINT_SRCS := -F $(FE_RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))

include tools/tools.mk

.DEFAULT_GOAL := all

include syn/synth.mk
include tools/synth.mk
include tools/netlist.mk
include syn/layout/layout.mk
include tools/pnr.mk

.PHONY: synth synth-fe coverage coverage-report

# synth: the whole design at the slow corner, failing on negative setup slack
synth:
	@mkdir -p $(SYN_OUT) && rm -f $(SYN_OUT)/summary.txt
	@status=0; $(SYNTH_CMD) > $(SYN_OUT)/synth.log 2>&1 || status=$$?; \
	if [ -f $(SYN_OUT)/summary.txt ] && [ $$status -le 1 ]; then cat $(SYN_OUT)/summary.txt; \
	else tail -n 40 $(SYN_OUT)/synth.log; fi; \
	echo "synthesis log: $(SYN_OUT)/synth.log"; exit $$status

# synth-fe: the front end at the slow corner with its macros
FE_SYN_UNITS := enm_fe_ddc enm_fe_ring enm_fe_corr enm_fe_sync enm_fe_resamp enm_fe_out enm_fe_control

synth-fe:
	$(MAKE) synth SYN_TOP=enm_fe_top SYN_FILELIST=$(FE_RTL_LIST) SYN_SDC=syn/enm_fe.sdc \
		SYN_OUT=$(BUILD)/synth-fe SYN_UNITS="$(FE_SYN_UNITS)"

# coverage: every top-level test in the coverage build, failing on a missed goal
coverage:
	$(PYTHON) scripts/coverage.py --list dv/tests/top.list --filelist $(TB_LIST) --top enm_tb_top \
		--exclusions dv/coverage_exclusions.txt --known dv/tests/known_issues.list \
		--build $(BUILD)/coverage --jobs $(JOBS)

coverage-report:
	$(PYTHON) scripts/coverage.py --list dv/tests/top.list --filelist $(TB_LIST) --top enm_tb_top \
		--exclusions dv/coverage_exclusions.txt --known dv/tests/known_issues.list \
		--build $(BUILD)/coverage --jobs $(JOBS) --report-only

ci: lint elab test mutants-ci coverage formal

.PHONY: sbm-plant fe-tables-report test-fe-cordic test-fe-sync mutants-equiv test-decoder test-sw test-saturation test-sbm all ci lint lint-verilator lint-slang lint-format elab test test-models test-top test-fe test-fe-models model ber tables-check clean

all: lint elab test

# lint: both readers on the shipped build
lint: lint-verilator lint-slang lint-format tables-check

lint-verilator:
	verilator --lint-only -Wall --top-module enm_harq_top -Wno-MULTITOP \
		$(LINT_SRCS) rtl/lint/enm_waivers.vlt
	verilator --lint-only -Wall --top-module enm_fe_top -Wno-MULTITOP \
		$(FE_LINT_SRCS) rtl/lint/enm_waivers.vlt

# waived: casts that only match at the default sizes (the manager is parameterized
# for formal), and defaults kept in unique case statements as a safe state
lint-slang:
	slang --top enm_harq_top -Wextra -Werror -Wno-useless-cast -Wno-case-redundant-default \
		-F $(RTL_LIST) $(MACRO_MODELS)
	slang --top enm_fe_top -Wextra -Werror -Wno-useless-cast -Wno-case-redundant-default \
		-F $(FE_RTL_LIST) $(MACRO_MODELS)

RTL_SOURCES := $(shell find rtl -name '*.sv')

lint-format:
	@for file in $(RTL_SOURCES); do \
		verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; exit 1; }; \
	done

tables-check:
	$(PYTHON) scripts/code_design.py --check
	$(PYTHON) scripts/fe_design.py --check

# fe-tables-report: the front end's filter and interpolator figures
fe-tables-report:
	$(PYTHON) scripts/fe_design.py --report

# elab: the synthesis reader refuses latches, loops and undriven or multiply driven nets
elab: $(MACRO_MODELS_CAT)
	$(ELAB_CMD)
	$(ELAB_FE_CMD)

$(MACRO_MODELS_CAT): $(MACRO_MODELS)
	@mkdir -p $(dir $@)
	cat $^ > $@

# test: model checks, then every listed simulation
test: test-models test-sw test-decoder test-sbm test-top test-fe-cordic test-fe-sync test-fe-models test-fe

# test-sw: the register header against the register map
test-sw:
	@mkdir -p $(BUILD)/sw
	$(CC) -std=c11 -Wall -Wextra -Werror -pedantic -I sw -o $(BUILD)/sw/regs_check dv/sw/enm_harq_regs_check.c
	$(BUILD)/sw/regs_check
	$(CC) -std=c11 -Wall -Wextra -Werror -pedantic -I sw -o $(BUILD)/sw/fe_regs_check dv/sw/enm_fe_regs_check.c
	$(BUILD)/sw/fe_regs_check

# test-saturation: a per-link counter driven to saturation, outside CI
test-saturation:
	$(PYTHON) scripts/run_tests.py --list dv/tests/saturation.list --filelist $(TB_LIST) \
		--top enm_tb_top --known dv/tests/known_issues.list --build $(BUILD)/saturation \
		--jobs $(JOBS) --timeout 3600 --sim-cmd '$(SIM_CMD)'

test-models:
	$(PYTHON) -m pytest -q dv/model

test-decoder:
	$(PYTHON) scripts/run_tests.py --list dv/tests/decoder.list --filelist dv/unit/decoder/tb_decoder.f \
		--top tb_decoder --known dv/tests/known_issues.list --build $(BUILD)/test-decoder \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)' \
		--extra "$(abspath dv/model/enm_ref_decoder.c dv/model/enm_ref_dpi.c)"

test-fe-cordic:
	$(PYTHON) scripts/run_tests.py --list dv/fe/unit/cordic/cordic.list --filelist dv/fe/unit/cordic/tb_cordic.f \
		--top tb_cordic --known dv/tests/known_issues.list --build $(BUILD)/test-fe-cordic \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)'

# test-fe-sync: the sync unit testbench, on vectors from the bit-exact model
test-fe-sync:
	$(PYTHON) dv/fe/unit/sync/sync_vectors.py --out $(BUILD)/test-fe-sync/vectors
	$(PYTHON) scripts/run_tests.py --list dv/fe/unit/sync/sync.list --filelist dv/fe/unit/sync/tb_sync.f \
		--top tb_sync --known dv/tests/known_issues.list --build $(BUILD)/test-fe-sync \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)'

# sbm-plant: deliberate test bugs in copies of the manager's RTL, each must fail a test
sbm-plant:
	$(PYTHON) scripts/sbm_plant.py --sim-cmd '$(SIM_CMD)' --build $(abspath $(BUILD))/sbm-plant --jobs $(JOBS)

test-sbm:
	$(PYTHON) scripts/run_tests.py --list dv/tests/sbm.list --filelist dv/unit/sbm/tb_sbm.f \
		--top tb_sbm --known dv/tests/known_issues.list --build $(BUILD)/test-sbm \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)'

test-top:
	$(PYTHON) scripts/run_tests.py --list dv/tests/top.list --filelist $(TB_LIST) \
		--top enm_tb_top --known dv/tests/known_issues.list --build $(BUILD)/test \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)'

# test-fe: the front end's top-level tests, each generated by the reference model first
test-fe:
	$(PYTHON) scripts/run_tests.py --list dv/fe/tests/top.list --filelist dv/fe/tb/enm_fe_tb.f \
		--top enm_fe_tb_top --known dv/fe/tests/known_issues.list --build $(BUILD)/test-fe \
		--jobs $(JOBS) --sim-cmd '$(SIM_CMD)' \
		--prepare '$(PYTHON) dv/fe/tests/fe_gen.py {name} {seed} --folder {folder}'

test-fe-models:
	$(PYTHON) -m pytest -q dv/fe/model

# formal: manager proofs at reduced sizes, one SymbiYosys task after another
FORMAL_TASKS := own bound bound2 free free2 reach

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for task in $(FORMAL_TASKS); do \
		echo "== formal $$task"; \
		(cd formal && sby -f enm_sbm.sby -d $(abspath $(BUILD))/formal/$$task $$task); \
	done

# model: the Murphi models, outside CI
model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in model/*.m; do \
		name=$$(basename $$m .m); \
		echo "== $$name"; \
		rumur $$m --output $(BUILD)/model/$$name.c; \
		cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
		timeout 300 $(BUILD)/model/$$name; \
	done

# ber: error-rate targets from the bit-exact and floating-point models, outside CI
ber:
	$(PYTHON) scripts/ber.py --out $(BUILD)/ber

# mutants: deliberate one-line faults, each in a copy of the tree
mutants-ci:
	$(PYTHON) scripts/mutants.py run --sim-cmd '$(SIM_CMD)' \
		--build $(abspath $(BUILD))/mutants

mutants:
	$(PYTHON) scripts/mutants.py run --all --sim-cmd '$(SIM_CMD)' \
		--build $(abspath $(BUILD))/mutants

mutants-equiv:
	$(PYTHON) dv/mutants/eqy/prove.py M11 M27 M30

# regress: long random runs on fixed seeds, outside CI, then the frames they delivered
.PHONY: regress

regress:
	@status=0; $(PYTHON) scripts/run_tests.py --list dv/tests/regress.list --filelist $(TB_LIST) \
		--top enm_tb_top --known dv/tests/known_issues.list --build $(BUILD)/regress \
		--jobs $(JOBS) --timeout 3600 --sim-cmd '$(SIM_CMD)' || status=$$?; \
	$(PYTHON) scripts/regress_totals.py --list dv/tests/regress.list --build $(BUILD)/regress \
		|| status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
