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

.PHONY: all lint lint-full lint-lite test elab clean

all: lint test

lint: lint-full lint-lite

lint-full:
	$(VERILATOR_LINT) -f $(RTL_F)
	$(SLANG_LINT) -f $(RTL_F)

lint-lite:
	$(VERILATOR_LINT) +define+DSN_LITE -f $(RTL_LITE_F)
	$(SLANG_LINT) -D DSN_LITE -f $(RTL_LITE_F)

include tools/flow.mk
include dv/model/model.mk
include dv/unit/bch/unit.mk
include dv/unit/rs/unit.mk
include dv/unit/core/unit.mk
include dv/tb/tb.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

TEST_TARGETS := test-model test-bch test-rs test-core test-top

# Each suite runs even when an earlier one fails, and the last line sums them
test:
	@mkdir -p $(BUILD)/logs
	@status=0; \
	for suite in $(TEST_TARGETS); do \
	  $(MAKE) --no-print-directory $$suite 2>&1 | tee $(BUILD)/logs/$$suite.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	done; \
	$(PYTHON) dv/scripts/summarize.py $(BUILD)/logs $(TEST_TARGETS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
