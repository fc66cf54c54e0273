# Daisen-FEC build, lint and test

SHELL     := bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3
JOBS      ?= 2

RTL_F      := rtl/dsn_fec.f
RTL_LITE_F := rtl/dsn_fec_lite.f
TOP        := dsn_fec

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt
SLANG_LINT     := $(SLANG) --top $(TOP) -Wextra -Werror

.PHONY: all lint lint-full lint-lite lint-formal test coverage elab clean

all: lint test

lint: lint-full lint-lite lint-formal

lint-full:
	$(VERILATOR_LINT) -f $(RTL_F)
	$(SLANG_LINT) -f $(RTL_F)

lint-lite:
	$(VERILATOR_LINT) +define+DSN_LITE -f $(RTL_LITE_F)
	$(SLANG_LINT) -D DSN_LITE -f $(RTL_LITE_F)

# The decode core and the receive decode path at the formal size (DSN_CFG_FORMAL), through
# their wrappers
FORMAL_CORE_TOP := dsn_sc_decode_core_formal
FORMAL_PATH_TOP := dsn_rx_decode_path_formal
FORMAL_PATH_RTL = $(CORE_RTL) rtl/dsn_sc_seg_pkg.sv rtl/dsn_sc_seg_syndrome.sv rtl/dsn_sc_arrival.sv \
  rtl/dsn_ram_sp.sv rtl/dsn_window_departure.sv rtl/dsn_window_flip_in.sv rtl/dsn_window_rmw.sv \
  rtl/dsn_window_memory.sv rtl/dsn_formal_pkg.sv

lint-formal:
	$(VERILATOR) --lint-only -Wall --top-module $(FORMAL_CORE_TOP) rtl/lint.vlt $(CORE_RTL) \
	  rtl/dsn_formal_pkg.sv dv/formal/$(FORMAL_CORE_TOP).sv
	$(SLANG) --top $(FORMAL_CORE_TOP) -Wextra -Werror $(CORE_RTL) rtl/dsn_formal_pkg.sv \
	  dv/formal/$(FORMAL_CORE_TOP).sv
	$(VERILATOR) --lint-only -Wall --top-module $(FORMAL_PATH_TOP) rtl/lint.vlt $(FORMAL_PATH_RTL) \
	  dv/formal/$(FORMAL_PATH_TOP).sv
	$(SLANG) --top $(FORMAL_PATH_TOP) -Wextra -Werror $(FORMAL_PATH_RTL) dv/formal/$(FORMAL_PATH_TOP).sv

# Sub-makes join the job pool of a parallel make (make -jN), so that builds and test runs
# share its slots, and take -jN of their own otherwise
pool_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(1))

# Compiler cache in the build folder, shared by the builds of the tree, so that a build
# made again compiles only the files that changed. Paths are taken relative to the tree.
# A cache named in the environment is kept.
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
CACHE_MAKE_FLAGS := $(if $(OBJCACHE),OBJCACHE=$(OBJCACHE))
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

include tools/flow.mk
include dv/cover/cover.mk
include dv/model/model.mk
include dv/unit/bch/unit.mk
include dv/unit/rs/unit.mk
include dv/unit/core/unit.mk
include dv/unit/rxpath/unit.mk
include dv/tb/tb.mk
include dv/gate/gate.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

TEST_TARGETS := test-model test-bch test-rs test-core test-rxpath test-top test-xstart

# Each suite runs even when an earlier one fails, and the last line sums them.
# TEST_PARALLEL=1 runs the suites in one job pool (make -jN, or JOBS slots), each with its
# own log, and prints the logs in order at the end. The pool starts the suites longest
# first, and their builds and test runs take its slots as they come free. The file that
# they all depend on is made first, so that no two suites write it.
TEST_PARALLEL ?= 0
TEST_FIRST       := test-top test-xstart test-core
TEST_START_ORDER := $(foreach suite,$(TEST_FIRST),$(filter $(suite),$(TEST_TARGETS))) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

test:
	@mkdir -p $(BUILD)/logs
	@status=0; \
	if [ "$(TEST_PARALLEL)" = 1 ]; then \
	  $(MAKE) --no-print-directory $(BUILD)/cover/assertions.vlt > /dev/null || exit 1; \
	  rm -f $(BUILD)/logs/*.status; \
	  $(MAKE) --no-print-directory -k $(call pool_jobs,$(JOBS)) \
	    $(patsubst %,$(BUILD)/logs/%.status,$(TEST_START_ORDER)); \
	  for suite in $(TEST_TARGETS); do \
	    cat $(BUILD)/logs/$$suite.log; \
	    [ "$$(cat $(BUILD)/logs/$$suite.status 2>/dev/null)" = 0 ] || status=1; \
	  done; \
	else \
	  for suite in $(TEST_TARGETS); do \
	    $(MAKE) --no-print-directory $$suite 2>&1 | tee $(BUILD)/logs/$$suite.log; \
	    [ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	  done; \
	fi; \
	$(PYTHON) dv/scripts/summarize.py $(BUILD)/logs $(TEST_TARGETS) || status=1; \
	exit $$status

# One suite of the pool, with its log and exit status
$(BUILD)/logs/%.status: FORCE
	@start=$$(date +%s); $(MAKE) --no-print-directory $* > $(BUILD)/logs/$*.log 2>&1; status=$$?; \
	echo "$* took $$(( $$(date +%s) - start )) s" >> $(BUILD)/logs/$*.log; echo $$status > $@

.PHONY: FORCE
FORCE:

# The CI steps in one job pool (make -jN ci-steps), so that the builds, runs and proofs of
# every step take the slots that the others leave free. The steps start in CI_STEPS order, the longest first. Each writes its log and exit
# status to $(BUILD)/ci and its wall and processor time to $(BUILD)/ci/times.txt.
CI_JOBS  ?= $(JOBS)
CI_STEPS ?= test mutants formal lint-elab
ci_step_test      = test TEST_PARALLEL=1 TB_RUN_JOBS=$(CI_JOBS) TB_LITE_RUN_JOBS=$(CI_JOBS)
ci_step_mutants   = mutants MUTANT_JOBS=$(CI_JOBS)
ci_step_formal    = formal FORMAL_JOBS=$(CI_JOBS)
ci_step_lint-elab = -Otarget lint elab

.PHONY: ci-steps
ci-steps: $(patsubst %,$(BUILD)/ci/%.status,$(CI_STEPS))

$(BUILD)/ci/%.status: FORCE
	@mkdir -p $(BUILD)/ci
	+@TIMEFORMAT="$*: %0R s wall, %0U s user, %0S s system"; status=0; \
	{ time $(MAKE) --no-print-directory $(ci_step_$*) > $(BUILD)/ci/$*.log 2>&1 || status=$$?; } 2>> $(BUILD)/ci/times.txt; \
	echo "$$(grep "^$*:" $(BUILD)/ci/times.txt | tail -n 1), exit $$status"; echo $$status > $@

# Line, branch and cover-point coverage of the CI runs, unit and top level. The benches
# are built with coverage, so the data that make test left are merged as they are, and
# only a run older than its bench is made again. Fails below COVERAGE_LIMIT percent of
# the RTL's lines or branches over all runs, or on a cover point with no hits that is not
# listed in dv/cover/known_gaps.txt.
COVERAGE_LIMIT := 90
COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_BINS   = $(BCH_FULL_BIN) $(BCH_FORMAL_BIN) $(RS_BIN) $(CORE_BIN) $(TB_BIN) $(TB_LITE_BIN)
COVERAGE_DATA   = $(BCH_COVERAGE_DATA) $(RS_COVERAGE_DATA) $(CORE_COVERAGE_DATA) $(TB_COVERAGE_DATA)

coverage_merge = verilator_coverage --write $(COVERAGE_DIR)/$(1).dat $(2) && \
	verilator_coverage --filter-type line --write-info $(COVERAGE_DIR)/$(1).info $(COVERAGE_DIR)/$(1).dat

coverage:
	@start=$$(date +%s); \
	for bin in $(COVERAGE_BINS); do $(MAKE) --no-print-directory $$bin || exit 1; done; \
	echo "builds took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); $(MAKE) --no-print-directory -k $(call pool_jobs,2) $(COVERAGE_DATA); status=$$?; \
	echo "runs took $$(( $$(date +%s) - start )) s"; exit $$status
	@rm -rf $(COVERAGE_DIR); mkdir -p $(COVERAGE_DIR)
	@$(call coverage_merge,units,$(BCH_BUILD_DIR)/coverage/*.dat $(RS_COVERAGE_DATA) $(CORE_BUILD_DIR)/coverage/*.dat)
	@$(call coverage_merge,full,$(TB_BUILD)/coverage/*.dat)
	@$(call coverage_merge,lite,$(TB_LITE_BUILD)/coverage/*.dat)
	@$(call coverage_merge,merged,$(COVERAGE_DIR)/units.dat $(COVERAGE_DIR)/full.dat $(COVERAGE_DIR)/lite.dat)
	@status=0; \
	for set in units full lite; do \
	  awk -v name=$$set -v table=$(COVERAGE_DIR)/$$set.txt -f dv/tb/coverage_summary.awk \
	    $(COVERAGE_DIR)/$$set.info || status=1; \
	done; \
	awk -v name=merged -v table=$(COVERAGE_DIR)/merged.txt -v limit=$(COVERAGE_LIMIT) \
	  -f dv/tb/coverage_summary.awk $(COVERAGE_DIR)/merged.info || status=1; \
	awk -v known=$(COVER_DIR)/known_gaps.txt -f $(COVER_DIR)/cover_points.awk $(COVER_SV) $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/cover_points.txt || status=1; \
	tail -n 1 $(COVERAGE_DIR)/cover_points.txt; grep -E 'NOT HIT|MISSING|known gap|KNOWN GAP' $(COVERAGE_DIR)/cover_points.txt; \
	echo "tables in $(COVERAGE_DIR)"; exit $$status

clean:
	rm -rf $(BUILD)
