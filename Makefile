# Nantahala-ATS build targets
TEST ?=
SEED ?=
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
	python3 dv/run_tests.py --build $(BUILD)/test $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

elab:
	$(ELAB_CHECK)

# Full-size synthesis at the slow corner, netlist and reports in $(BUILD)/synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD)

# One-line RTL faults, each run on its own copy against the test that should fail
MUTANT_BUILD := $(BUILD)/mutants

.PHONY: mutants
mutants:
	dv/mutants/run.sh $(MUTANT_BUILD)

clean:
	rm -rf $(BUILD)
