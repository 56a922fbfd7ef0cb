# simulation with Poppy: one run of the test runner's template
SIM_TEMPLATE = poppy sim -f {flist} --top {top} --seed {seed} {plusargs}

# synthesis elaboration with gatesyn
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches \
	--lists $(BUILD)/elab/ $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F)

# synthesis with gatesyn, and the worst paths from its reports
SYNTH_CMD = gatesyn tools/synth.tcl $(TOP) $(RTL_F) $(SYNTH_SDC) $(SYNTH_DIR) \
	"$(SLOW_LIBS) $(MACRO_LIBS)" "$(SYNTH_UNITS)" $(SYNTH_STAGES)
SYNTH_REPORT = $(PYTHON) tools/synth_report.py $(SYNTH_DIR) "$(SYNTH_UNITS)"

# layout of one unit ($*) by the stock flow, with laypnr in place of openroad
PNR_FLOW_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	DESIGN_NAME=$* WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* NUM_CORES=$(PNR_CORES) \
	OPENROAD_EXE=$(shell command -v laypnr)

# equivalence of the unit's routed netlist with its RTL, by eqcheck
PNR_EQ_CMD = EQ_THREADS=$(PNR_CORES) sh tools/eqcheck_unit.sh $* $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
	$(BUILD)/synth/$*/stages $(EQ_DIR)/$* $(RTL_F) $(SLOW_LIBS) $(MACRO_LIBS)

# gate-level simulation of the whole netlist in Poppy, cell delays off
GLS_TEMPLATE = poppy sim -nospecify -f {flist} --top {top} --seed {seed} {plusargs}
GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_RESET_CMD = poppy sim -nospecify -f $(GLS_DIR)/netlist.f $(GLS_RESET_TB) \
	--top ol_gls_reset_tb --seed 1

# equivalence of a mutated RTL copy with the RTL from reset, by eqcheck; the
# mutant runner fills in the braces
MUTANT_EQ_CMD = sh tools/eqcheck_mutant.sh {top} {out} {golden} {mutant} {budget} {params} -- $(MACRO_LIBS)
