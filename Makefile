# Nantahala-ATS build targets
TEST ?=
SEED ?=
# Jobs at once follow the cores of the machine. A run in the simulator of make
# test keeps about two cores busy, a Verilator run or a proof one.
CORES := $(shell nproc)
HALF_CORES := $(shell echo $$(( ($(CORES) + 1) / 2 )))
TEST_JOBS ?= $(HALF_CORES)
BUILD ?= build
TOP := nat_ats
RTL_LIST := rtl/nat_ats.f
CHECKER_LIST := rtl/nat_checkers.f
TB_LIST := dv/tb.f
SDC := syn/nat_ats.sdc

include tools/tools.mk

.PHONY: all lint test elab synth clean

all: lint elab test

# Verilator and slang on each shipped build: the release size and both formal sizes
FORMAL_SIZES := NUM_PORTS=2,QUEUES_PER_PORT=2,NUM_STREAMS=4,NUM_GROUPS=2,NUM_DESCRIPTORS=16 \
	NUM_PORTS=1,QUEUES_PER_PORT=4,NUM_STREAMS=4,NUM_GROUPS=2,NUM_DESCRIPTORS=16

lint:
	verilator --lint-only -Wall -F $(RTL_LIST) --top-module $(TOP)
	slang --quiet -F $(RTL_LIST) --top $(TOP)
	slang --quiet -F $(RTL_LIST) -F $(CHECKER_LIST) --top $(TOP)
	@for size in $(FORMAL_SIZES); do \
	  echo "lint at $$size"; \
	  verilator --lint-only -Wall -F $(RTL_LIST) --top-module $(TOP) \
	    $$(echo $$size | tr ',' '\n' | sed 's/^/-G/') || exit 1; \
	  slang --quiet -F $(RTL_LIST) --top $(TOP) \
	    $$(echo $$size | tr ',' '\n' | sed 's/^/-G /') || exit 1; \
	done

test:
	python3 -m pytest -q -p no:cacheprovider dv/checkers
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(TEST_JOBS) $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

elab:
	$(ELAB_CHECK)

# Full-size synthesis at the slow corner, netlist and reports in $(BUILD)/synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD)

# Place and route from one configuration, each routed netlist proved equal to
# its RTL: the block at the layout size and the descriptor manager alone at its
# release size with the block's constraints, and the FRER engine whole with its
# own constraints
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := syn/layout/config.mk
PNR_SIZE := NUM_PORTS=2 QUEUES_PER_PORT=16 NUM_STREAMS=1024 NUM_GROUPS=128 NUM_DESCRIPTORS=256
PNR_UNITS := nat_regs nat_sched nat_group nat_desc nat_watch nat_egress nat_power
PNR_REPORT := syn/layout/report.tcl
PNR_NETLIST_TB := dv/netlist/nat_netlist_tb.sv
PNR_NETLIST_PKG := rtl/nat_pkg.sv
PNR_NETLIST_SIZE := $(PNR_SIZE)
PNR_NETLIST_LOGS = $(PNR_DIR)/rtl/netlist_sim.log $(PNR_DIR)/synth/netlist_sim.log \
	$(PNR_DIR)/proof/netlist_sim.log
NETLIST_RTL_DIR := $(BUILD)/netlist_rtl
PNR_DESC_DIR := $(BUILD)/pnr_desc
PNR_DESC_SIZE := NUM_QUEUES=128 NUM_STREAMS=1024 NUM_DESCRIPTORS=4096
PNR_FRER_DIR := $(BUILD)/pnr_frer

# The netlist testbench on the RTL at the layout size, so that a failure on the
# netlist points at synthesis or layout. Each layout with a testbench also runs
# it first.
.PHONY: netlist_rtl
netlist_rtl:
	mkdir -p $(NETLIST_RTL_DIR)
	$(call PNR_RTL_SIM,$(NETLIST_RTL_DIR)/sim.log)

# Every check of every layout runs, even after one has failed, and the target
# fails at the end
PNR_FAILURES = $(PNR_DIR)/failures.txt

.PHONY: pnr pnr_block pnr_desc pnr_frer
pnr: pnr_block pnr_desc pnr_frer
	@failed=0; for list in $(PNR_DIR)/failures.txt $(PNR_DESC_DIR)/failures.txt $(PNR_FRER_DIR)/failures.txt; do \
	  if [ ! -f $$list ] || [ -s $$list ]; then echo "pnr failed, $$list:"; cat $$list; failed=1; fi; \
	done; exit $$failed

# Steps of one layout. One without a netlist testbench skips the netlist tests.
define PNR_LAYOUT
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/rtl $(PNR_DIR)/synth $(PNR_DIR)/proof $(PNR_FLOW_RESULTS)
	touch $(PNR_FAILURES)
	$(if $(PNR_NETLIST_TB),$(call PNR_RTL_SIM,$(PNR_DIR)/rtl/netlist_sim.log) \
	  || echo "netlist test on the RTL" >> $(PNR_FAILURES))
	$(PNR_SYNTH_CMD)
	$(if $(PNR_NETLIST_TB),$(call PNR_NETLIST_SIM,$(PNR_DIR)/synth/$(TOP).v,$(PNR_DIR)/synth/netlist_sim.log) \
	  || echo "netlist test on the synthesized netlist" >> $(PNR_FAILURES))
	cp $(PNR_DIR)/synth/$(TOP).v $(PNR_FLOW_RESULTS)/1_2_yosys.v
	cp $(SDC) $(PNR_FLOW_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_CMD) finish
	$(PNR_REPORT_CMD) || echo "sign-off figures" >> $(PNR_FAILURES)
	cp $(PNR_FLOW_RESULTS)/6_final.v $(PNR_DIR)/proof/routed.v
	$(if $(PNR_NETLIST_TB),$(call PNR_NETLIST_SIM,$(PNR_DIR)/proof/routed.v,$(PNR_DIR)/proof/netlist_sim.log) \
	  || echo "netlist test on the routed netlist" >> $(PNR_FAILURES))
	$(PNR_REF_CMD)
	$(PNR_EQUIV_CMD) || echo "equivalence" >> $(PNR_FAILURES)
	@$(PNR_SUMMARY)
endef

pnr_block:
	$(PNR_LAYOUT)

# The descriptor manager alone at release size, with the block's constraints.
# It has no netlist testbench of its own.
pnr_desc: TOP := nat_desc
pnr_desc: PNR_DIR := $(PNR_DESC_DIR)
pnr_desc: PNR_SIZE := $(PNR_DESC_SIZE)
pnr_desc: PNR_UNITS :=
pnr_desc: PNR_NETLIST_TB :=
pnr_desc: PNR_NETLIST_LOGS :=
pnr_desc:
	$(PNR_LAYOUT)

# The FRER engine whole at its release size, with its own constraints
pnr_frer: TOP = $(FRER_TOP)
pnr_frer: RTL_LIST = $(FRER_RTL_LIST)
pnr_frer: CHECKER_LIST = $(FRER_CHECKER_LIST)
pnr_frer: SDC := syn/nat_frer.sdc
pnr_frer: PNR_DIR := $(PNR_FRER_DIR)
pnr_frer: PNR_SIZE :=
pnr_frer: PNR_UNITS := nat_frer_regs nat_frer_ingress nat_frer_recover nat_frer_sweep nat_frer_output
pnr_frer: PNR_NETLIST_TB := dv/frer/netlist/nat_frer_netlist_tb.sv
pnr_frer: PNR_NETLIST_PKG := rtl/frer/nat_frer_pkg.sv
pnr_frer: PNR_NETLIST_SIZE :=
pnr_frer:
	$(PNR_LAYOUT)

# One-line RTL faults, each run on its own copy against the test that should
# fail. Each block has its own table, and both run even after one has failed.
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_BLOCKS := ats frer
export MUTANT_JOBS ?= $(HALF_CORES)

.PHONY: mutants
mutants:
	@failed=0; for block in $(MUTANT_BLOCKS); do \
	  dv/mutants/run.sh --block $$block $(MUTANT_BUILD)/$$block || failed=1; \
	done; exit $$failed

# Every listed test and seed in Verilator, with line, branch and cover-point
# coverage. Each bench is built once, and its runs start when its build is done.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= $(CORES)
COVERAGE_KNOWN := $(wildcard dv/tests/known_issues*.txt) dv/coverage/known_issues.txt
# The longest runs head the shaping list, so that list goes first, and the FRER
# engine's lists go last. Each block is judged on its own runs, RTL, exclusions
# and cover points.
COVERAGE_LISTS := dv/tests/test_list_shaping.txt \
	$(filter-out dv/tests/test_list_shaping.txt dv/tests/test_list_frer%,$(wildcard dv/tests/test_list*.txt))
COVERAGE_FRER_LISTS := dv/tests/test_list_frer.txt dv/tests/test_list_frer_unit.txt
COVERAGE_FRER_JUDGE := --name coverage_frer --cover-file dv/frer/tb/nat_frer_cover.sv \
	--rtl 'rtl/frer/*' 'rtl/lib/*' --exclusions exclusions_frer.txt
# The per-cycle code of the design runs about five times faster at -O1 than at
# -O0, which repays the longer compile. Code run once stays at -O0. Two groups
# of C++ files a job keep every job busy, while fewer groups compile faster in
# all.
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal --coverage-line --coverage-user \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(COVERAGE_JOBS) \
	--output-groups $(shell echo $$(( 2 * $(COVERAGE_JOBS) ))) \
	dv/coverage/coverage.vlt -F {filelist} --top-module {top} -Mdir {build}
VERILATOR_RUN := {build}/V{top} +verilator+seed+{seed} +verilator+coverage+file+{run}.dat \
	{options} {plusargs}

.PHONY: coverage
coverage:
	NAT_SIM_BUILD='$(VERILATOR_BUILD)' NAT_SIM_CMD='$(VERILATOR_RUN)' \
	  NAT_SIM_RANDOM_INIT='+verilator+rand+reset+2' \
	  python3 dv/run_tests.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) \
	  --list $(COVERAGE_LISTS) $(COVERAGE_FRER_LISTS) --known $(COVERAGE_KNOWN); \
	  status=$$?; python3 dv/coverage/run_coverage.py $(COVERAGE_BUILD) --list $(COVERAGE_LISTS) \
	  --known $(COVERAGE_KNOWN) || status=1; \
	  python3 dv/coverage/run_coverage.py $(COVERAGE_BUILD) --list $(COVERAGE_FRER_LISTS) \
	  --known $(COVERAGE_KNOWN) $(COVERAGE_FRER_JUDGE) || status=1; \
	  exit $$status

# SymbiYosys proofs at the formal sizes, one line per proof. Each proof has a
# time limit, so they take only half the cores, beside the coverage runs.
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= $(HALF_CORES)

.PHONY: formal
formal:
	python3 dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS)

# FRER engine: its own top, file lists, tests and checks, also run by the
# shaper's lint, elab and test targets
FRER_TOP := nat_frer
FRER_RTL_LIST := rtl/nat_frer.f
FRER_CHECKER_LIST := rtl/nat_frer_checkers.f
FRER_TEST_LISTS := dv/tests/test_list_frer.txt dv/tests/test_list_frer_unit.txt
FRER_KNOWN := $(wildcard dv/tests/known_issues_frer.txt)

.PHONY: lint_frer elab_frer test_frer model

lint: lint_frer
lint_frer:
	verilator --lint-only -Wall -F $(FRER_RTL_LIST) --top-module $(FRER_TOP)
	slang --quiet -F $(FRER_RTL_LIST) --top $(FRER_TOP)
	slang --quiet -F $(FRER_RTL_LIST) -F $(FRER_CHECKER_LIST) --top $(FRER_TOP)

elab: elab_frer
elab_frer: TOP := $(FRER_TOP)
elab_frer: RTL_LIST := $(FRER_RTL_LIST)
elab_frer:
	$(ELAB_CHECK)

test_frer:
	python3 dv/run_tests.py --build $(BUILD)/test_frer --jobs $(TEST_JOBS) --list $(FRER_TEST_LISTS) \
	  --known $(FRER_KNOWN) $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# Full-size synthesis of the FRER engine with the shaper's script and
# libraries, netlist and reports in $(BUILD)/synth_frer
.PHONY: synth_frer
synth_frer: TOP := $(FRER_TOP)
synth_frer: RTL_LIST := $(FRER_RTL_LIST)
synth_frer: SDC := syn/nat_frer.sdc
synth_frer: SYNTH_DIR := $(BUILD)/synth_frer
synth_frer:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD)

# Murphi models of the recovery rules and the pipeline, outside CI. Each must
# finish within five minutes; a time-out fails the target.
MODEL_BUILD := $(BUILD)/model

model:
	mkdir -p $(MODEL_BUILD)
	@for source in dv/model/*.m; do \
	  name=$$(basename $$source .m); echo "model $$name"; \
	  rumur --threads 2 --output $(MODEL_BUILD)/$$name.c $$source || exit 1; \
	  cc -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread || exit 1; \
	  timeout 300 $(MODEL_BUILD)/$$name || exit 1; \
	done

clean:
	rm -rf $(BUILD)
