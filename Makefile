# ============================================================================
# Makefile : lint, design read, regression and mutation runs
# ============================================================================
TOP          := sm_top
RTL_FLIST    := rtl/sm_top.f
LINT_WAIVERS := rtl/lint/waivers.vlt
BUILD        := build
JOBS         ?= $(shell nproc)
RTL_SOURCES  := $(sort $(wildcard rtl/*.v rtl/include/*.vh))
FORMAT_FLAGS := rtl/lint/verible.flags

include tools/tools.mk
include syn/sg13g2.mk
include syn/pnr/units.mk

PYTHON       ?= python3

# ----------------------------------------------------------------------------
# Job slots and wall-clock limits
# ----------------------------------------------------------------------------
# The regressions, mutant runs and proofs take their job slots from make's
# jobserver, so that make -jN runs N jobs in all across its targets. Their
# recipes start with + for that. A target run without -j runs JOBS jobs.
# Builds and runs start longest first by the expected seconds of RUN_COSTS,
# which dv/costs.py writes from the results of make test and make coverage.
RUN_COSTS         ?= dv/run_costs.tsv

# The wall-clock limits are guards only, because every bench ends a stuck
# run by its own cycle watchdog. No job shares a core, so a run takes about
# its CPU time on 2 cores as on 8, and each limit is about three times the
# longest of its kind in dv/run_costs.tsv: ecc_te_traffic (128 s in make
# test), te_slot0_time (298 s with the Verilator options of make coverage)
# and the coverage build of the two-instance bench (429 s, all of it on one
# slot at worst). A mutant runs a test of at most about 80 s (collar_seed1
# in make test), and its limit leaves room for the test's watchdog, which a
# mutant may reach.
TEST_TIMEOUT      ?= 400
VLT_TIMEOUT       ?= 900
VLT_BUILD_TIMEOUT ?= 1200
MUTANT_TIMEOUT    ?= 900

REGRESS      := $(PYTHON) dv/regress.py --compile '$(SIM_COMPILE)' --run '$(SIM_RUN)' \
                --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --costs $(RUN_COSTS) \
                --cost-column simulator

.PHONY: all tools-check lint lint-verilator lint-slang lint-tables elab synth synth-reduced pnr gl-sim test test-verilator tb-verilator tb-verilator-top tb-verilator-dual fault-detect bira-maps coverage mutants mutants-ci mutants-equiv mutants-planted formal formal-faults formal-slow clean

all: lint test elab

tools-check:
	@for tool in verilator verilator_coverage slang verible-verilog-format eqy yosys sby $(SIM_BIN) $(SYN_BIN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "$$tool is not installed" >&2; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-tables lint-format

lint-verilator:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint/verilator \
	  $(LINT_WAIVERS) -f $(RTL_FLIST)
	@echo "lint: Verilator clean on $(RTL_FLIST)"

lint-slang:
	slang -q --top $(TOP) -f $(RTL_FLIST) -Wextra -Werror --error-limit=0
	@echo "lint: slang clean on $(RTL_FLIST)"

# The whole top is linted once more with each further slot table: the
# four-slot table, the same RAM slots without a ROM slot, and the same slots
# single-port and without ECC. These builds add the reasoned waivers of
# rtl/lint/waivers_tables.vlt.
TABLE_DEFINES := SM_CONFIG_REDUCED SM_CONFIG_NOROM SM_CONFIG_PLAIN
TABLE_WAIVERS := rtl/lint/waivers_tables.vlt

lint-tables:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for define in $(TABLE_DEFINES); do \
	  verilator --lint-only -Wall --top-module $(TOP) +define+$$define \
	    --Mdir $(BUILD)/lint/$$define $(LINT_WAIVERS) $(TABLE_WAIVERS) -f $(RTL_FLIST) \
	    && slang -q --top $(TOP) -D $$define -f $(RTL_FLIST) -Wextra -Werror --error-limit=0 \
	    && echo "lint: Verilator and slang clean on $(RTL_FLIST) with $$define" \
	    || { echo "lint: $$define not clean" >&2; status=1; }; \
	done; \
	exit $$status

lint-format:
	@rtl/lint/format_check.sh $(FORMAT_FLAGS) $(BUILD)/lint/format $(RTL_SOURCES)

# ----------------------------------------------------------------------------
# Formatting
# ----------------------------------------------------------------------------
# make format rewrites the RTL in place. make format-equiv then compares the
# netlist of the work tree with that of FORMAT_BASE, which must be the same,
# in the default build and with each define of FORMAT_DEFINES.
FORMAT_BASE    ?= HEAD
FORMAT_DEFINES ?= $(REDUCED_DEFINE)

.PHONY: lint-format format format-equiv

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false --inplace \
	  $(RTL_SOURCES)

format-equiv:
	rtl/lint/format_equiv.sh $(FORMAT_BASE) $(BUILD)/format-equiv $(FORMAT_DEFINES)

# ----------------------------------------------------------------------------
# Design read in synthesis
# ----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK) $(TOP) $(RTL_FLIST) $(BUILD)/elab/elab.log

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ----------------------------------------------------------------------------
synth:
	$(SYNTH_BLOCK) $(TOP) $(RTL_FLIST) syn/sm_top.sdc $(BUILD)/synth

# ----------------------------------------------------------------------------
# Unit and whole-block layouts at both corners, equivalence of the routed
# netlists
# ----------------------------------------------------------------------------
# PNR_UNITS can name a subset of the rows of syn/pnr/units.mk, where the row
# top4 is the four-slot block whole. Every named row runs, and the target
# fails at the end if any of them failed.
PNR_CORES    ?= 4

pnr:
	@status=0; \
	$(foreach unit,$(PNR_UNITS),NUM_CORES=$(PNR_CORES) $(PNR) $(unit) $(call pnr_top,$(unit)) \
	  '$(call pnr_params,$(unit))' '$(call pnr_clocks,$(unit))' '$(call pnr_async,$(unit))' \
	  '$(call pnr_define,$(unit))' $(call pnr_sdc,$(unit)) $(BUILD)/pnr/$(unit) \
	  || status=1;) \
	$(PNR_SUMMARY) $(BUILD)/pnr $(PNR_UNITS) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis of the four-slot build
# ----------------------------------------------------------------------------
# The same sources with the slot table of rtl/include/sm_config_reduced.vh,
# the build that the whole-block layout takes.
REDUCED_DEFINE := SM_CONFIG_REDUCED

synth-reduced:
	SYN_DEFINES=$(REDUCED_DEFINE) $(SYNTH_BLOCK) $(TOP) $(RTL_FLIST) syn/sm_top.sdc $(BUILD)/synth-reduced

# ----------------------------------------------------------------------------
# Synthesized netlists in the simulator, from X
# ----------------------------------------------------------------------------
# The full-size netlist of make synth and the four-slot netlist run top-level
# tests with the kit's cell models and no delays, and must leave reset with
# every control output known. rom_four_slot runs the ROM of the four-slot
# table key-on and in-field and compares its signature with the model's.
# The full-size tests after the first four cover the fuse program under a
# core reset, the stop drain, trst_n around the TAP post and the registered
# read return of the ECC slots.
GL_TESTS         ?= regs_reset_values mission_traffic march_corner_1000 ecc_backdoor_decode \
                    repair_core_reset_program stop_drain_mats tap_trst_update \
                    ecc_mission_sweep ecc_source_switch
GL_REDUCED_TESTS ?= march_rom_par rom_four_slot
GL_SEED          ?= 1

gl-sim: synth synth-reduced
	@status=0; \
	$(foreach test,$(GL_TESTS),$(GL_SIM) $(BUILD)/synth/$(TOP).v $(BUILD)/gl-sim $(test) $(GL_SEED) \
	  || status=1;) \
	$(foreach test,$(GL_REDUCED_TESTS),GL_DEFINES=$(REDUCED_DEFINE) $(GL_SIM) \
	  $(BUILD)/synth-reduced/$(TOP).v $(BUILD)/gl-sim-reduced $(test) $(GL_SEED) || status=1;) \
	exit $$status

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
# Each bench's build cache is removed once its last test has run, so that
# the regression leaves only its logs. KEEP_CACHES=1 keeps them for reruns,
# and TEST_BENCHES names benches to run alone.
KEEP_CACHES  ?=
TEST_BENCHES ?=

test:
	@rm -rf $(BUILD)/test/*/*.log
	+$(REGRESS) --build $(BUILD)/test --results $(BUILD)/test/results.tsv \
	  $(if $(KEEP_CACHES),,--drop-caches) $(foreach bench,$(TEST_BENCHES),--bench $(bench))

# ----------------------------------------------------------------------------
# Regression in Verilator
# ----------------------------------------------------------------------------
# Each option set gets its own build folder, so that a build with extra
# options (coverage, say) never replaces the plain one.
VLT_OPTS          ?=
# Job slots of one bench build: its C++ compile jobs and the threads of the
# Verilator front end. The benches built at once take VLT_BUILD_JOBS times
# VLT_JOBS slots.
VLT_JOBS          ?= 4
VLT_BUILD_JOBS    ?= 2
VLT_TAG           := $(if $(strip $(VLT_OPTS)),$(shell printf '%s' '$(VLT_OPTS)' | md5sum | cut -c1-8),plain)
VLT_DIR           ?= $(BUILD)/verilator/$(VLT_TAG)
VLT_BENCHES       ?=
VLT_LEAVE_OUT     ?=
VLT_KNOWN         := dv/tests/known_issues_verilator.list
VLT_REGRESS       := VLT_OPTS='$(VLT_OPTS)' VLT_JOBS=$(VLT_JOBS) \
                     $(PYTHON) dv/regress.py --compile 'dv/verilator.sh compile' \
                     --run 'dv/verilator.sh run' --jobs $(JOBS) --timeout $(VLT_TIMEOUT) \
                     --build-jobs $(VLT_BUILD_JOBS) --build-timeout $(VLT_BUILD_TIMEOUT) \
                     --known $(VLT_KNOWN) --build $(VLT_DIR) --slots-var VLT_JOBS \
                     --costs $(RUN_COSTS) --cost-column verilator \
                     $(foreach bench,$(VLT_BENCHES),--bench $(bench)) \
                     $(if $(VLT_LEAVE_OUT),--leave-out $(VLT_LEAVE_OUT))

test-verilator:
	@rm -rf $(VLT_DIR)/*/*.log $(VLT_DIR)/*/cache/coverage
	+$(VLT_REGRESS) --results $(VLT_DIR)/results.tsv

tb-verilator:
	+$(VLT_REGRESS) --build-only

tb-verilator-top:
	+$(VLT_REGRESS) --build-only --bench top

tb-verilator-dual:
	+$(VLT_REGRESS) --build-only --bench dual

# ----------------------------------------------------------------------------
# Line, branch and cover point coverage
# ----------------------------------------------------------------------------
# The Verilator regression runs with coverage into its own folder. The report
# runs even after a failed test, so that its figures are printed, and the
# target then fails on either result. COV_LEAVE_OUT lists further seeds of
# long tests that the coverage run leaves out, because the figures hold
# without them (dv/README.rst section 10.6); make test runs them all.
COV_DIR      := $(BUILD)/coverage
COV_LEAVE_OUT ?= dv/coverage/left_out.list
COV_OPTS     := --coverage-line --coverage-user dv/coverage/coverage.vlt
COV_REPORT   := $(PYTHON) dv/coverage/report.py --exclusions dv/coverage/exclusions.list \
                --known dv/coverage/known_misses.list

coverage:
	@rm -rf $(COV_DIR)/*/cache/coverage $(COV_DIR)/*/*.log $(COV_DIR)/results.tsv \
	  $(COV_DIR)/merged.dat $(COV_DIR)/annotate
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory test-verilator VLT_OPTS='$(COV_OPTS)' VLT_DIR=$(COV_DIR) \
	    VLT_LEAVE_OUT=$(COV_LEAVE_OUT); \
	  tests=$$?; \
	  echo "coverage: build and runs took $$(( $$(date +%s) - start )) s on $$(nproc) cores"; \
	  verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/*/cache/coverage/*.dat \
	    && verilator_coverage --annotate $(COV_DIR)/annotate $(COV_DIR)/merged.dat >/dev/null \
	    || { echo "coverage: the databases could not be merged" >&2; exit 1; }; \
	  $(COV_REPORT) $(COV_DIR)/merged.dat --results $(COV_DIR)/results.tsv --runs $(COV_DIR) \
	    --holes $(COV_DIR)/holes.txt; \
	  report=$$?; \
	  [ $$tests -eq 0 ] && [ $$report -eq 0 ]

# ----------------------------------------------------------------------------
# Fault detection figure
# ----------------------------------------------------------------------------
# The campaign runs as the parts of the top-level list, one job each.
# dv/fault_detect.py sums the figure over the logs, and fails unless every
# part from 1 to the count they name printed its own figure once.
FD_LOGS      := $(BUILD)/fault-detect/top/march_fault_detect.*.log

fault-detect:
	@rm -f $(FD_LOGS)
	+$(REGRESS) --build $(BUILD)/fault-detect --select top/march_fault_detect
	$(PYTHON) dv/fault_detect.py $(FD_LOGS)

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
# A mutant counts as killed by its test's checks or cycle watchdog, and a run
# that reaches MUTANT_TIMEOUT is an error.
MUTANTS        ?=
MUTANT_LIST    ?= dv/mutants/ci.list
MUTATE         := $(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.tsv \
                  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --regress "$(REGRESS)" \
                  --costs $(RUN_COSTS)

mutants:
	+$(MUTATE) --build $(BUILD)/mutants $(foreach id,$(MUTANTS),--only $(id))

mutants-ci:
	+$(MUTATE) --build $(BUILD)/mutants-ci --list $(MUTANT_LIST)

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --build $(BUILD)/mutants-equiv

# The deliberate test bugs of the ECC codec and the ROM signature, each
# against the test named for it. Not in CI.
mutants-planted:
	+$(PYTHON) dv/mutants/run.py --table dv/mutants/planted.tsv --jobs $(JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --regress "$(REGRESS)" --costs $(RUN_COSTS) \
	  --build $(BUILD)/mutants-planted

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# The proofs have wall-clock limits, so each must have a core of its own.
# Within make's job slots no job shares a core, and FORMAL_JOBS caps the
# proofs at once in a call without -j. PROOFS names jobs to run alone.
FORMAL_JOBS ?= $(JOBS)
PROOFS      ?=
FORMAL      := $(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS) $(foreach job,$(PROOFS),--only $(job))

formal:
	+$(FORMAL) --build $(BUILD)/formal

formal-faults:
	+$(FORMAL) --build $(BUILD)/formal --faults

formal-slow:
	+$(FORMAL) --build $(BUILD)/formal --slow

clean:
	rm -rf $(BUILD)
