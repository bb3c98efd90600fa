# ============================================================================
# Makefile : lint, design read, regression and mutation runs
# ============================================================================
TOP          := sm_top
RTL_FLIST    := rtl/sm_top.f
LINT_WAIVERS := rtl/lint/waivers.vlt
BUILD        := build
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 600

include tools/tools.mk
include syn/sg13g2.mk

PYTHON       ?= python3
REGRESS      := $(PYTHON) dv/regress.py --compile '$(SIM_COMPILE)' --run '$(SIM_RUN)' \
                --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

.PHONY: all tools-check lint lint-verilator lint-slang elab synth test tb-verilator tb-verilator-top tb-verilator-dual fault-detect bira-maps mutants mutants-ci mutants-equiv formal formal-faults formal-slow clean

all: lint test elab

tools-check:
	@for tool in verilator slang eqy yosys $(SIM_BIN) $(SYN_BIN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "$$tool is not installed" >&2; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint/verilator \
	  $(LINT_WAIVERS) -f $(RTL_FLIST)
	@echo "lint: Verilator clean on $(RTL_FLIST)"

lint-slang:
	slang -q --top $(TOP) -f $(RTL_FLIST) -Wextra -Werror --error-limit=0
	@echo "lint: slang clean on $(RTL_FLIST)"

# ----------------------------------------------------------------------------
# Design read in synthesis
# ----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK) $(TOP) $(RTL_FLIST) $(BUILD)/elab/elab.log

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ----------------------------------------------------------------------------
synth:
	$(SYNTH) $(TOP) $(RTL_FLIST) syn/sm_top.sdc $(BUILD)/synth

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
test:
	@rm -rf $(BUILD)/test/*/*.log
	$(REGRESS) --build $(BUILD)/test --results $(BUILD)/test/results.tsv

# ----------------------------------------------------------------------------
# Testbench builds in Verilator
# ----------------------------------------------------------------------------
# Several RTL files carry no timescale, so the default is given here rather
# than in the sources.
VERILATOR_TB := verilator --binary --timing --timescale 1ns/1ps -Irtl/include -j $(JOBS) \
                dv/tb/tb_waivers.vlt --top-module tb

tb-verilator: tb-verilator-top tb-verilator-dual

tb-verilator-top:
	$(VERILATOR_TB) -f dv/tb/tb.f --Mdir $(BUILD)/verilator/top

tb-verilator-dual:
	$(VERILATOR_TB) -f dv/system/dual/tb.f --Mdir $(BUILD)/verilator/dual

# ----------------------------------------------------------------------------
# Fault detection figure
# ----------------------------------------------------------------------------
fault-detect:
	$(REGRESS) --build $(BUILD)/fault-detect --select top/march_fault_detect
	@grep -h '^fault detection:' $(BUILD)/fault-detect/top/march_fault_detect.*.log \
	  || { echo "fault-detect: the run printed no figure" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Redundancy analyzer against the exhaustive search
# ----------------------------------------------------------------------------
BIRA_MAPS    ?= 20000
BIRA_DIR     := $(BUILD)/bira-maps

bira-maps:
	@mkdir -p $(BIRA_DIR)
	$(SIM_COMPILE) dv/unit/bira/tb.f tb $(BIRA_DIR)/cache
	@start=$$(date +%s); \
	  $(SIM_RUN) dv/unit/bira/tb.f tb $(BIRA_DIR)/cache 1 +TEST=bira_maps +MAPS=$(BIRA_MAPS) \
	  > $(BIRA_DIR)/bira_maps.log 2>&1; status=$$?; \
	  grep -h '^MISS\|^FAIL' $(BIRA_DIR)/bira_maps.log; \
	  grep -h '^bira maps:' $(BIRA_DIR)/bira_maps.log \
	    || { echo "bira-maps: the run printed no figure" >&2; exit 1; }; \
	  echo "bira maps: run time $$(( $$(date +%s) - start )) s"; \
	  grep -q '^TEST bira_maps PASSED' $(BIRA_DIR)/bira_maps.log && [ $$status -eq 0 ]

# ----------------------------------------------------------------------------
# Mutation runs
# ----------------------------------------------------------------------------
MUTANTS        ?=
MUTANT_TIMEOUT ?= 300
MUTATE         := $(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.tsv \
                  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --regress "$(REGRESS)"

mutants:
	$(MUTATE) --build $(BUILD)/mutants $(foreach id,$(MUTANTS),--only $(id))

mutants-ci:
	$(MUTATE) --build $(BUILD)/mutants-ci --list dv/mutants/ci.list

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --build $(BUILD)/mutants-equiv

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
FORMAL_JOBS ?= 2
FORMAL      := $(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS)

formal:
	$(FORMAL) --build $(BUILD)/formal

formal-faults:
	$(FORMAL) --build $(BUILD)/formal --faults

formal-slow:
	$(FORMAL) --build $(BUILD)/formal --slow

clean:
	rm -rf $(BUILD)
