# =============================================================================
# Makefile  Lint, test and implementation targets
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON       ?= python3
JOBS         ?= $(shell nproc)
SIM          ?= verilator
SUITE        ?=
TEST         ?=
BUILD_DIR    ?=
SELECT       ?=
INIT_SEED    ?=
CI_SELECT    ?= dv/tests/ci.select
DRY_RUN      ?=
PRUNE        ?=
OBJECT_CACHE ?=
TEST_TIMEOUT ?= 300
COVERAGE_MIN ?= 90
LINT_BUILDS  ?=
TOP          ?= dgv_top
FILELIST     ?= rtl/dgv_top.f
MUTANT       ?= all

LINT_WAIVERS := rtl/lint_waivers.vlt
MEM_MODELS   := $(shell grep -v '^\s*\#' rtl/mem_models.f)
RTL_SOURCES   = $(shell find rtl syn dv -name '*.sv' -o -name '*.svh' | sort)
RUNNER_ARGS   = --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
                $(if $(SUITE),--suite $(SUITE)) $(if $(TEST),--test $(TEST)) \
                $(if $(BUILD_DIR),--build-root $(BUILD_DIR)) $(if $(SELECT),--select $(SELECT)) \
                $(if $(PRUNE),--prune) $(if $(OBJECT_CACHE),--object-cache $(OBJECT_CACHE)) \
                $(if $(DRY_RUN),--dry-run) $(if $(INIT_SEED),--init-seed $(INIT_SEED))

# make test runs the CI selection, unless SUITE, TEST or SELECT names other
# tests. It builds each testbench once with coverage counters, runs the tests
# of CI_SELECT and COVERAGE_SELECT on those builds, and keeps their data for
# make coverage.
COVERAGE_SELECT ?= dv/coverage/units.select dv/coverage/top.select
CI_RUN         = $(if $(SUITE)$(TEST)$(SELECT),,ci)
COUNTER_DIR    = $(if $(BUILD_DIR),$(BUILD_DIR),build)/counters
TEST_SELECT    = $(if $(CI_RUN),--counters --select $(COUNTER_DIR)/tests.select)

# Team tool commands and the elab, synth and pnr targets
include tools/tools.mk

.PHONY: help lint test regress framerate coverage mutants mutants-ci prove format clean

help:
	@echo "make lint                      Verilator and slang lint of every lint build"
	@echo "make test                      the CI tests of dv/tests/ci.select and dv/coverage/*.select in builds"
	@echo "                               with coverage counters (SIM=verilator or SIM=$(TEAM_SIM), BUILD_DIR=folder)"
	@echo "make test [SUITE=s] [TEST=t]   the tests of one list, or one test of any list"
	@echo "make test [SELECT=file]        run only the tests named in a selection file"
	@echo "make regress                   every test of every list in dv/tests, longer variants included"
	@echo "make test|regress DRY_RUN=1    list the builds and tests that would run"
	@echo "make test [PRUNE=1]            delete each build's objects after its last test (CI)"
	@echo "make test [OBJECT_CACHE=dir]   compile through an object cache shared with other trees"
	@echo "make test|regress INIT_SEED=n  random initial state from seed n, stimulus from each test's seed"
	@echo "make test-team-sim             the tests of dv/tests/team_sim.select in the team simulator"
	@echo "make elab                      synthesis lint of every build in rtl/lint_builds.txt"
	@echo "make synth [TOP=t FILELIST=f]  synthesis at the slow corner into build/synth/TOP"
	@echo "make pnr [TOP=t]               place and route of the synthesized netlist"
	@echo "make framerate [SIM=s]         1280x800 hierarchical job at L = 64, cycles and frames/s (hours)"
	@echo "make coverage                  line and branch coverage of the last make test, at least COVERAGE_MIN=$(COVERAGE_MIN)%"
	@echo "make formal [PROOF=name]       the proofs of dv/formal in parallel, each must pass"
	@echo "                               (FORMAL_JOBS=n, FORMAL_TIMEOUT=seconds, BUILD_DIR=folder)"
	@echo "make mutants [MUTANT=id]       run rows of dv/mutants/mutants.tsv"
	@echo "make mutants-ci                run the rows of units listed in dv/mutants/ci_units.list"
	@echo "make prove MUTANT=id           prove a surviving mutant equivalent"
	@echo "make format                    report files that Verible would reformat"
	@echo "make clean                     remove build/"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# Testbenches are elaborated by slang alone, each list named after its top
TB_LISTS := $(sort $(wildcard dv/unit/*/tb_*.f dv/tb/tb_*.f))

# Lines of "top file-list [overrides]" from LINT_BUILDS and rtl/lint_builds.txt
define lint_builds
{ for build in $(LINT_BUILDS); do echo "$${build%%:*} $${build#*:}"; done; \
  grep -v -e '^\s*#' -e '^\s*$$' rtl/lint_builds.txt; }
endef

lint:
	@status=0; \
	while read -r top filelist overrides; do \
	  if [ ! -f "$$filelist" ]; then \
	    echo "lint: FAILED, file list $$filelist of $$top does not exist"; status=1; continue; \
	  fi; \
	  echo "lint: $$top $$filelist $$overrides"; \
	  verilator --lint-only --quiet -Wall $(LINT_WAIVERS) $(addprefix -v ,$(MEM_MODELS)) \
	    -f $$filelist --top-module $$top $$overrides < /dev/null || status=1; \
	  slang -q -Werror --allow-lib-module-redef $(addprefix -v ,$(MEM_MODELS)) \
	    -f $$filelist --top $$top $$overrides < /dev/null || status=1; \
	done < <($(lint_builds)); \
	for filelist in $(TB_LISTS); do \
	  top=$$(basename $$filelist .f); \
	  echo "lint: $$top $$filelist"; \
	  slang -q -Werror --single-unit -f $$filelist --top $$top < /dev/null || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; echo "lint: passed"

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	$(if $(SUITE)$(DRY_RUN),,$(MAKE) -C dv/model check)
	$(if $(CI_RUN),mkdir -p $(COUNTER_DIR) && cat $(CI_SELECT) $(COVERAGE_SELECT) > $(COUNTER_DIR)/tests.select)
	$(PYTHON) tools/run_tests.py --sim $(SIM) $(RUNNER_ARGS) $(TEST_SELECT)

# Every list, the tests that left CI for their length included
regress:
	$(if $(SUITE)$(DRY_RUN),,$(MAKE) -C dv/model check)
	$(PYTHON) tools/run_tests.py --sim $(SIM) $(RUNNER_ARGS)

# -----------------------------------------------------------------------------
# Frame rate
# -----------------------------------------------------------------------------

# One 1280x800 hierarchical job checked against the model. It runs for hours,
# so its list stays out of dv/tests/*.list and out of CI.
FRAMERATE_TIMEOUT ?= 43200

framerate:
	$(PYTHON) tools/run_tests.py --sim $(SIM) --jobs $(JOBS) --timeout $(FRAMERATE_TIMEOUT) \
	  --list dv/tests/long/framerate.list $(if $(BUILD_DIR),--build-root $(BUILD_DIR))

# The report merges the data of the last make test, which ran every CI test in
# builds with counters. Without that data make test runs first. Tests that
# failed still leave their data, so the report is written either way, and it
# fails unless every test of the run passed and left data.
COVERAGE_DIR = $(if $(BUILD_DIR),$(BUILD_DIR),build)/coverage

coverage:
	$(if $(wildcard $(COUNTER_DIR)/test_summary.txt),,$(MAKE) test || true)
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	status=0; \
	grep -q '^[0-9]* tests, 0 failed,' $(COUNTER_DIR)/test_summary.txt || \
	  { echo "coverage: a test of make test failed or did not run"; status=1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COUNTER_DIR)/*/*.dat || status=1; \
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat || status=1; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --minimum $(COVERAGE_MIN) \
	  --summary $(COUNTER_DIR)/test_summary.txt --missed $(COVERAGE_DIR)/missed.txt \
	  | tee $(COVERAGE_DIR)/report.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

PROOF         ?=
FORMAL_JOBS    ?= $(shell nproc)
FORMAL_TIMEOUT ?= 1200

.PHONY: formal

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  dv/formal/run.sh $(or $(BUILD_DIR),build/formal) $(PROOF)

# -----------------------------------------------------------------------------
# Mutation
# -----------------------------------------------------------------------------

mutants:
	dv/mutants/run.sh $(MUTANT)

mutants-ci:
	dv/mutants/run.sh ci

prove:
	dv/mutants/prove.sh $(MUTANT)

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------

# Reports only, so a badly formatted file never stops a build
format:
	@unformatted=0; \
	for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "format: $$file"; unformatted=$$((unformatted + 1)); }; \
	done; \
	echo "format: $$unformatted files would be reformatted"

clean:
	rm -rf build
