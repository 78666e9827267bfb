# Team tool commands, included by the Makefile

# Simulator command template for dv/run_tests.py
export NAT_SIM_CMD := poppy sim --cache {build}/cache {options} -F {filelist} --top {top} --seed {seed} {plusargs}

# Random initial state of every flop and RAM word of the design, for tests
# marked random-init in the test lists
export NAT_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module nat_ats \
	--two-state-module nat_sched --two-state-module nat_group --two-state-module nat_desc

# Synthesis lint of the whole design: no latch outside the clock gate, no loop,
# no undriven or multiply driven net. The clock-gate wrapper is a black box
# because its behavioural latch is the gate; --gate refuses a module with
# parameters.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox nat_clock_gate \
	--clock clk --reset rst_n -F $(RTL_LIST)

# Full-size synthesis for ASAP7 at the slow corner; the script prints the
# summary on stdout and leaves its log beside the reports
SYNTH_DIR = $(BUILD)/synth
SYNTH_CMD = gatesyn tools/synth.tcl $(TOP) $(RTL_LIST) $(SDC) $(SYNTH_DIR) 2> $(SYNTH_DIR)/synth.log \
	|| { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
