# Staircase decode core unit testbench, included from the top Makefile

CORE_UNIT_DIR := dv/unit/core
CORE_BUILD_DIR := $(BUILD)/core
CORE_VERILATOR ?= $(VERILATOR)

CORE_RTL := \
	rtl/dsn_fec_pkg.sv \
	rtl/dsn_gf_tables_pkg.sv \
	rtl/dsn_bch_gf_pkg.sv \
	rtl/dsn_sched_pkg.sv \
	rtl/dsn_bch_locator_t3.sv \
	rtl/dsn_bch_locator_t2.sv \
	rtl/dsn_bch_decoder.sv \
	rtl/dsn_clock_gate.sv \
	rtl/dsn_store_queue.sv \
	rtl/dsn_store_merge.sv \
	rtl/dsn_store_lane.sv \
	rtl/dsn_syndrome_store.sv \
	rtl/dsn_sched_period.sv \
	rtl/dsn_sched_issue.sv \
	rtl/dsn_sched_veto.sv \
	rtl/dsn_sched_route.sv \
	rtl/dsn_sched_addr.sv \
	rtl/dsn_sched_flags.sv \
	rtl/dsn_window_scheduler.sv \
	rtl/dsn_sc_decode_core.sv

CORE_MODEL_CPP := \
	dv/model/dsn_codec.cpp \
	dv/model/dsn_util.cpp \
	dv/model/dsn_window.cpp

CORE_TB_CPP := $(CORE_UNIT_DIR)/core_tb.cpp $(CORE_MODEL_CPP)
CORE_TB_DEPS := $(CORE_TB_CPP) $(CORE_UNIT_DIR)/core_store_access.h dv/model/dsn_model.h \
	$(CORE_UNIT_DIR)/unit.mk

# The bench runs for a few minutes, while gcc at -O2 took over 20 minutes of a CI run on
# the generated code, so that code is compiled at -O1 and its start-up part at -O0.
CORE_VERILATOR_FLAGS := --cc --exe --assert $(COVER_FLAGS) \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS -std=c++17 \
	-CFLAGS -I$(abspath $(CORE_UNIT_DIR)) -CFLAGS -I$(abspath dv/model)
CORE_MAKE_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

CORE_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+5

CORE_BIN := $(CORE_BUILD_DIR)/Vdsn_sc_decode_core
CORE_COVER_SV := $(COVER_DIR)/dsn_sched_issue_cover.sv $(COVER_DIR)/dsn_sched_veto_cover.sv
CORE_COVERAGE_DATA := $(CORE_BUILD_DIR)/coverage/ci.done

.PHONY: test-core lint-core

$(CORE_BIN): $(CORE_RTL) $(CORE_TB_DEPS) $(CORE_COVER_SV) $(COVER_VLT)
	mkdir -p $(CORE_BUILD_DIR)
	$(CORE_VERILATOR) $(CORE_VERILATOR_FLAGS) --Mdir $(CORE_BUILD_DIR) \
		--top-module dsn_sc_decode_core $(CORE_RTL) $(CORE_COVER_SV) $(abspath $(CORE_TB_CPP))
	$(MAKE) -C $(CORE_BUILD_DIR) -f Vdsn_sc_decode_core.mk $(call pool_jobs,$(JOBS)) $(CORE_MAKE_FLAGS) $(CACHE_MAKE_FLAGS)

# One coverage file a case, and a stamp once the run has closed
core_run = rm -rf $(CORE_BUILD_DIR)/coverage; mkdir -p $(CORE_BUILD_DIR)/coverage; \
	$(CORE_BIN) $(CORE_RUN_FLAGS) +coverage_dir=$(CORE_BUILD_DIR)/coverage | tee $(CORE_BUILD_DIR)/core.log; \
	status=$${PIPESTATUS[0]}; \
	if grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' $(CORE_BUILD_DIR)/core.log; then touch $(CORE_COVERAGE_DATA); fi; \
	exit $$status

test-core: $(CORE_BIN)
	@$(core_run)

# Coverage data, from the run of test-core or made here when older than the bench
$(CORE_COVERAGE_DATA): $(CORE_BIN)
	-@$(core_run) > /dev/null
	@tail -n 1 $(CORE_BUILD_DIR)/core.log; test -f $@

lint-core:
	$(VERILATOR) --lint-only -Wall --top-module dsn_sc_decode_core rtl/lint.vlt $(CORE_RTL)
	$(SLANG) --top dsn_sc_decode_core -Weverything -Wno-unused -Wno-implicit-conv $(CORE_RTL)
