# Team tool commands, included by the Makefile

# Simulator command template for dv/run_tests.py
export NAT_SIM_CMD := poppy sim --cache {build}/cache {options} -F {filelist} --top {top} --seed {seed} {plusargs}

# Random initial state of every flop and RAM word of the design, for tests
# marked random-init in the test lists. A module takes its whole subtree with
# it, and a module that a bench lacks is passed over, so one list serves the
# shaper, the FRER engine and the unit benches.
export NAT_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module nat_ats \
	--two-state-module nat_sched --two-state-module nat_group --two-state-module nat_desc \
	--two-state-module nat_frer --two-state-module nat_frer_recover

# Synthesis lint of the whole design: no latch, no loop, no undriven or
# multiply driven net. The clock-gate wrapper is read as synthesis builds it,
# around the kit's ICGx1 cell, a black box declared by the kit's own cell
# model. The lint knows that cell by its pins as a clock gate and follows each
# gated clock to clk. With the wrapper itself as the black box, every register
# before a gate enable looked like a clock of its own (SV-258). The wrapper's
# behavioural latch is left out, because --no-latches would refuse it, and
# --no-latches refuses a gate named by --gate too.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches -D NAT_ASAP7_CELLS \
	--ours $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	--blackbox ICGx1_ASAP7_75t_R --clock clk --reset rst_n -F $(RTL_LIST)

# Full-size synthesis for ASAP7 at the slow corner; the script prints the
# summary on stdout and leaves its log beside the reports
SYNTH_DIR = $(BUILD)/synth
SYNTH_CMD = gatesyn tools/synth.tcl $(TOP) $(RTL_LIST) $(SDC) $(SYNTH_DIR) 2> $(SYNTH_DIR)/synth.log \
	|| { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }

# Layout build: synthesis with its stages for the equivalence check, then the
# stock flow with laypnr in place of openroad. The flow takes the netlist as
# given, so make gets -o for the synthesis results. It starts with empty
# MAKEFLAGS, so that variables given to this make do not reach the flow. Each
# step of the flow sources flow_load.tcl after reading the design, so that the
# virtual clock of the input delays follows the tree. The flow is given the
# SDC of the block being laid out. PNR_THREADS is the thread count of
# synthesis, the flow and eqcheck.
PNR_THREADS ?= 8
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(addprefix $(PNR_LIB_DIR)/,$(addsuffix .lib,fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 \
	fakeregfile_128x64))
# The platform's barred cells, but for ICGx1, which the clock-gate wrapper
# places. Patterns on the command line take no brackets.
PNR_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICGx2*' 'ICGx3*' 'ICGx4*' 'ICGx5*' 'ICGx6*' 'ICGx8*'
PNR_SYNTH_CMD = gatesyn --top $(TOP) $(addprefix --lib ,$(PNR_LIBS)) --threads $(PNR_THREADS) \
	$(addprefix --dont-use ,$(PNR_DONT_USE)) \
	--sdc $(SDC) --same-polarity --reset rst_n --ignore-assertions \
	-D NAT_ASAP7_MACROS -D NAT_ASAP7_CELLS $(addprefix -G ,$(PNR_SIZE)) \
	$(addprefix --keep ,$(PNR_UNITS)) --stages $(PNR_DIR)/proof/stages \
	--stat $(PNR_DIR)/synth/cells.rpt -o $(PNR_DIR)/synth/$(TOP).v -F $(RTL_LIST) \
	2> $(PNR_DIR)/synth/synth.log || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
PNR_FLOW_RESULTS = $(abspath $(PNR_DIR))/flow/results/asap7/$(TOP)/base
PNR_FLOW_CMD = MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	DESIGN_NAME=$(TOP) SDC_FILE=$(abspath $(SDC)) WORK_HOME=$(abspath $(PNR_DIR))/flow \
	OPENROAD_EXE=$(shell command -v laypnr) \
	SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/synth/$(TOP).v NUM_CORES=$(PNR_THREADS) \
	LAYER_PARASITICS_FILE=$(abspath tools/flow_load.tcl) \
	-o $(PNR_FLOW_RESULTS)/1_2_yosys.v -o $(PNR_FLOW_RESULTS)/1_2_yosys.sdc

# Equivalence of the routed netlist with the RTL. eqcheck wants the inputs one
# folder below its working folder and no symbolic link on the way.
PNR_REF_CMD = gatesyn ref --top $(TOP) $(addprefix --lib ,$(PNR_LIBS)) --ignore-assertions \
	-D NAT_ASAP7_MACROS -D NAT_ASAP7_CELLS $(addprefix -G ,$(PNR_SIZE)) \
	--findings $(PNR_DIR)/proof/ref.found -o $(PNR_DIR)/proof/ref.v -F $(RTL_LIST)
PNR_EQUIV_JOB = printf '%s\n' "input_paths:" "  - ['proof/ref.v', 'proof/ref.v.boxes']" \
	"  - ['proof/routed.v', 'proof/ref.v.boxes']" "verilog_design1_top: '$(TOP)'" \
	"verilog_design2_top: '$(TOP)'" "liberty_files:" $(foreach lib,$(PNR_LIBS),"  - '$(lib)'") \
	"mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" "hints: ['proof/stages']" \
	"threads: $(PNR_THREADS)" "budget_wall_s: 3600" > $(PNR_DIR)/proof/job.yaml
PNR_EQUIV_CMD = $(PNR_EQUIV_JOB) && (cd $$(realpath $(PNR_DIR)) && eqcheck --config proof/job.yaml \
	> proof/eqcheck.log 2>&1) || { tail -n 20 $(PNR_DIR)/proof/eqcheck.log; false; }

# Sign-off figures of the routed block, in the flow's own environment
PNR_REPORT_CMD = $(PNR_FLOW_CMD) run RUN_SCRIPT=$(abspath $(PNR_REPORT)) RUN_LOG_NAME_STEM=7_report

# Netlist testbench on a netlist from X with the kit's cell models and the
# macro models, and on the RTL at the same size. The bench reads its block's
# package (PNR_NETLIST_PKG), which the netlist no longer holds, and the APB
# master in dv/common, and its top is named as its file.
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v $(wildcard rtl/lib/asap7/*.sv)
PNR_NETLIST_TOP = $(basename $(notdir $(PNR_NETLIST_TB)))
PNR_NETLIST_SIM = poppy sim -nospecify +incdir+dv/common $(PNR_NETLIST_PKG) $(1) $(addprefix -v ,$(PNR_CELL_MODELS)) \
	$(PNR_NETLIST_TB) --top $(PNR_NETLIST_TOP) $(addprefix -G ,$(PNR_NETLIST_SIZE)) > $(2) 2>&1 \
	&& grep -q '^TEST PASSED' $(2) || { tail -n 20 $(2); false; }
PNR_RTL_SIM = poppy sim -D NAT_NETLIST_RTL +incdir+dv/common -F $(RTL_LIST) -F $(CHECKER_LIST) $(PNR_NETLIST_TB) \
	--top $(PNR_NETLIST_TOP) $(addprefix -G ,$(PNR_NETLIST_SIZE)) > $(1) 2>&1 \
	&& grep -q '^TEST PASSED' $(1) || { tail -n 20 $(1); false; }

# Figures of the layout run, repeated at the end of its output. A missing
# line shows as a failed grep here and as a failed check in the list below it.
PNR_SUMMARY = grep -h -e '^layout ' -e '^Design area' \
	$(abspath $(PNR_DIR))/flow/logs/asap7/$(TOP)/base/7_report.log; \
	grep -H -o 'Inserted [0-9]* hold buffers' $(abspath $(PNR_DIR))/flow/logs/asap7/$(TOP)/base/[2-5]_*.log \
	| sed 's|.*/||'; \
	grep -h -o 'Verdict: [A-Z]* (exit [0-9])' $(PNR_DIR)/proof/eqcheck.log; \
	for log in $(PNR_NETLIST_LOGS); do \
	  printf '%s: ' $$log; grep -h '^TEST' $$log || echo 'no result'; done
