PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

TOP := ol_switch
RTL_F := rtl/ol_switch.f
MACRO_DIR := rtl/sim
MACRO_MODELS := $(sort $(wildcard $(MACRO_DIR)/*.v))
LINT_WAIVERS := rtl/lint/ol_lint.vlt
SIM_F := dv/tb.f
SIM_RTL_F := rtl/ol_sim.f
JOBS ?= $(shell nproc)
BUILD := build

SLANG_FLAGS := -Wextra -Werror --error-limit 0

# slow corner Liberty of the PDK cells, then of the macros
PDK_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(PDK_LIB)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(patsubst $(MACRO_DIR)/%.v,$(PDK_LIB)/%.lib,$(MACRO_MODELS))

SYNTH_SDC := syn/ol_switch.sdc
SYNTH_DIR = $(BUILD)/synth/$(TOP)
SWITCH_UNITS := u_buf u_cls u_qm u_frer u_csr g_line*.u_rx g_line*.u_tx
SYNTH_UNITS = $(if $(filter ol_switch,$(TOP)),$(SWITCH_UNITS))

# simulator and synthesis commands
include tools/tools.mk

.PHONY: lint elab test synth clean regs

# register header and testbench table, generated from one description
REGS_HEADER := sw/ol_switch_regs.h
REGS_FLAGS := -Wall -Wextra -Werror -fsyntax-only

regs:
	$(PYTHON) sw/gen_regs.py

lint:
	$(PYTHON) sw/gen_regs.py --check
	$(CC) -x c -std=c99 $(REGS_FLAGS) $(REGS_HEADER)
	$(CXX) -x c++ -std=c++11 $(REGS_FLAGS) $(REGS_HEADER)
	mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint \
		$(LINT_WAIVERS) -f $(RTL_F) -y $(MACRO_DIR)
	$(SLANG) --top $(TOP) $(SLANG_FLAGS) -f $(RTL_F) -y $(MACRO_DIR)

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD)

TARGETS_LIST := dv/tests/targets.txt

.PHONY: targets

test:
	mkdir -p $(BUILD)/test
	$(PYTHON) dv/scripts/run_tests.py --sim-cmd "$(SIM_TEMPLATE)" --rtl $(SIM_RTL_F) \
		--out $(BUILD)/test -j $(JOBS)

# Verilator: one build per top serves every test, and random initial state
# comes from +verilator+rand+reset+2 with the seed of each run
VL_DIR = $(BUILD)/test-vl
VL_TESTS_F := dv/verilator/ci_tests.txt
VL_KNOWN := --known dv/tests/known_failing.txt --known dv/verilator/known_failing.txt
VL_CI_ONLY = $(addprefix --only ,$(shell sed -e 's/\#.*//' $(VL_TESTS_F)))
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_MIN := 90
COVERAGE_KNOWN := dv/verilator/coverage_known.txt

.PHONY: test-vl test-vl-all coverage

test-vl:
	mkdir -p $(VL_DIR)
	$(PYTHON) dv/scripts/run_tests.py --sim verilator --out $(VL_DIR) --build-jobs $(JOBS) -j $(JOBS) \
		$(VL_KNOWN) $(VL_CI_ONLY)

test-vl-all:
	mkdir -p $(VL_DIR)
	$(PYTHON) dv/scripts/run_tests.py --sim verilator --out $(VL_DIR) --build-jobs $(JOBS) -j $(JOBS) \
		$(VL_KNOWN)

# the 10,000-frame shaping runs and the full size sweep, outside CI
targets:
	mkdir -p $(BUILD)/targets
	$(PYTHON) dv/scripts/run_tests.py --sim verilator --out $(BUILD)/targets --build-jobs $(JOBS) -j $(JOBS) \
		$(VL_KNOWN) --list $(TARGETS_LIST) --no-units

# the Verilator regression: every run of the test and unit lists, with line,
# branch and cover point coverage; the report runs even when a test fails
coverage:
	mkdir -p $(COVERAGE_DIR)
	find $(COVERAGE_DIR) \( -name coverage.dat -o -name cover_bins.txt \) -delete
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --sim verilator --coverage --out $(COVERAGE_DIR) \
		--vl-flags "--coverage-line --coverage-user dv/verilator/coverage.vlt" --build-jobs $(JOBS) -j $(JOBS) \
		$(VL_KNOWN) || status=$$?; \
	$(PYTHON) dv/scripts/coverage.py $(COVERAGE_DIR)/verilator --min $(COVERAGE_MIN) \
		--known $(COVERAGE_KNOWN) --bins-required && exit $$status

synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD)
	$(SYNTH_REPORT)

# layout sign-off, run outside CI: each unit is synthesized and laid out as
# its own top, and its routed netlist is checked against the RTL; the whole
# netlist runs the smoke test and a reset from unknown state
PNR_UNITS := ol_csr ol_buf ol_cls ol_qm ol_frer ol_rx ol_tx
PNR_CORES ?= $(JOBS)
PNR_DIR = $(BUILD)/pnr
EQ_DIR = $(BUILD)/eq
GLS_DIR = $(BUILD)/gls
GLS_NETLIST = $(BUILD)/synth/ol_switch/ol_switch.v
GLS_RESET_TB := dv/gls/ol_gls_reset_tb.sv

.PHONY: pnr pnr-gls $(addprefix pnr-,$(PNR_UNITS))

# every unit is laid out even when an earlier one fails, and the target
# fails if any of them did
pnr:
	status=0; $(MAKE) -k $(addprefix pnr-,$(PNR_UNITS)) pnr-gls || status=$$?; \
	for unit in $(PNR_UNITS); do \
		if [ -f $(PNR_DIR)/$$unit/passed ]; then result=passed; else result=FAILED; fi; \
		echo "$$unit: $$result, $$(cat $(PNR_DIR)/$$unit/summary.txt 2>/dev/null || echo no figures)"; \
	done; \
	if [ -f $(GLS_DIR)/passed ]; then echo "gate-level: passed"; else echo "gate-level: FAILED"; fi; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	rm -rf $(PNR_DIR)/$* $(EQ_DIR)/$*
	$(MAKE) synth TOP=$* SYNTH_STAGES=$(BUILD)/synth/$*/stages
	mkdir -p $(PNR_DIR)/$*
	/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt $(PNR_FLOW_CMD) > $(PNR_DIR)/$*/flow.log 2>&1 || \
		{ tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(PYTHON) syn/pnr_check.py $(PNR_DIR)/$*/reports/asap7/$*/base $(PNR_DIR)/$*/logs/asap7/$*/base \
		--time $(PNR_DIR)/$*/time.txt --summary $(PNR_DIR)/$*/summary.txt
	$(PNR_EQ_CMD)
	touch $(PNR_DIR)/$*/passed

# the bound checkers look inside the RTL's modules, so the netlist runs without
# them, and OL_GATE_LEVEL leaves out the testbench's deposits into the RTL
pnr-gls:
	rm -rf $(GLS_DIR)
	$(MAKE) synth
	mkdir -p $(GLS_DIR)
	printf '%s\n' +incdir+$(CURDIR)/rtl/include $(abspath $(GLS_NETLIST) $(MACRO_MODELS)) \
		$(GLS_CELL_MODELS) > $(GLS_DIR)/netlist.f
	{ echo +define+OL_GATE_LEVEL; grep -v '^dv/chk/' $(SIM_F); } > $(GLS_DIR)/tb.f
	$(PYTHON) dv/scripts/run_tests.py --sim-cmd "$(GLS_TEMPLATE)" --rtl $(GLS_DIR)/netlist.f \
		--tb $(GLS_DIR)/tb.f --out $(GLS_DIR)/test -j 1 --only smoke --no-units
	$(GLS_RESET_CMD) > $(GLS_DIR)/reset.log 2>&1 || { tail -n 20 $(GLS_DIR)/reset.log; exit 1; }
	grep -q "^TEST PASSED gls_reset$$" $(GLS_DIR)/reset.log
	touch $(GLS_DIR)/passed

# protocol models, run outside CI
MODELS := $(wildcard models/*.m)
MODEL_DIR = $(BUILD)/model

.PHONY: model

model:
	test -n "$(MODELS)"
	mkdir -p $(MODEL_DIR)
	for model in $(MODELS); do \
		name=$$(basename $$model .m); \
		rumur --output $(MODEL_DIR)/$$name.c $$model || exit 1; \
		$(CC) -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread || exit 1; \
		timeout 300 $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; \
		status=$$?; \
		if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$$name.log; then \
			tail -n 80 $(MODEL_DIR)/$$name.log; \
			echo "model $$name failed (exit $$status, 124 is the five-minute limit)"; \
			exit 1; \
		fi; \
		echo "model $$name: $$(grep "states, " $(MODEL_DIR)/$$name.log)"; \
	done

# proofs at small sizes, two at a time
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= 2

.PHONY: formal

formal:
	mkdir -p $(FORMAL_DIR)
	$(PYTHON) dv/formal/run.py --out $(FORMAL_DIR) -j $(FORMAL_JOBS)

# MUTANT_IDS=1,2 runs only those rows
mutants:
	mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/run.py --sim-cmd "$(SIM_TEMPLATE)" --eq-cmd "$(MUTANT_EQ_CMD)" \
		--out $(BUILD)/mutants -j $(JOBS) --timeout 2400 $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

clean:
	rm -rf $(BUILD) obj_dir
