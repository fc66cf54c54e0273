# Component decoder unit testbench, included from the top Makefile

BCH_UNIT_DIR := dv/unit/bch
BCH_BUILD_DIR := build/bch
BCH_VERILATOR ?= $(or $(VERILATOR),verilator)
BCH_PYTHON ?= $(or $(PYTHON),python3)
BCH_SEED ?= 1

BCH_RTL := \
	rtl/dsn_fec_pkg.sv \
	rtl/dsn_gf_tables_pkg.sv \
	rtl/dsn_bch_gf_pkg.sv \
	rtl/dsn_bch_locator_t3.sv \
	rtl/dsn_bch_locator_t2.sv \
	rtl/dsn_bch_decoder.sv

BCH_TB_CPP := \
	$(BCH_UNIT_DIR)/bch_unit_tb.cpp \
	$(BCH_UNIT_DIR)/bch_reference.cpp

BCH_TB_DEPS := $(BCH_TB_CPP) $(BCH_UNIT_DIR)/bch_reference.h $(BCH_UNIT_DIR)/unit.mk

BCH_VERILATOR_FLAGS := --cc --exe --assert \
	--x-assign unique --x-initial unique \
	-CFLAGS -O2 -CFLAGS -I$(abspath $(BCH_UNIT_DIR)) $(COVER_FLAGS)
BCH_MAKE_FLAGS := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

BCH_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(BCH_SEED) +seed=$(BCH_SEED)

BCH_FULL_BIN := $(BCH_BUILD_DIR)/full/Vdsn_bch_decoder
BCH_FORMAL_BIN := $(BCH_BUILD_DIR)/formal/Vdsn_bch_decoder_formal_tb
BCH_COVERAGE_DATA := $(BCH_BUILD_DIR)/coverage/full.dat $(BCH_BUILD_DIR)/coverage/formal.dat

.PHONY: test-bch bch-tables-check

bch-tables-check:
	$(BCH_PYTHON) rtl/gen/gen_gf_tables.py --check

$(BCH_FULL_BIN): $(BCH_RTL) $(BCH_TB_DEPS) $(COVER_VLT)
	mkdir -p $(BCH_BUILD_DIR)/full
	$(BCH_VERILATOR) $(BCH_VERILATOR_FLAGS) --Mdir $(BCH_BUILD_DIR)/full \
		--top-module dsn_bch_decoder $(BCH_RTL) $(abspath $(BCH_TB_CPP))
	$(MAKE) -C $(BCH_BUILD_DIR)/full -f Vdsn_bch_decoder.mk $(call pool_jobs,$(JOBS)) $(BCH_MAKE_FLAGS) $(CACHE_MAKE_FLAGS)

$(BCH_FORMAL_BIN): $(BCH_RTL) $(BCH_UNIT_DIR)/dsn_bch_decoder_formal_tb.sv $(BCH_TB_DEPS) $(COVER_VLT)
	mkdir -p $(BCH_BUILD_DIR)/formal
	$(BCH_VERILATOR) $(BCH_VERILATOR_FLAGS) -CFLAGS -DBCH_FORMAL --Mdir $(BCH_BUILD_DIR)/formal \
		--top-module dsn_bch_decoder_formal_tb $(BCH_RTL) \
		$(BCH_UNIT_DIR)/dsn_bch_decoder_formal_tb.sv $(abspath $(BCH_TB_CPP))
	$(MAKE) -C $(BCH_BUILD_DIR)/formal -f Vdsn_bch_decoder_formal_tb.mk $(call pool_jobs,$(JOBS)) $(BCH_MAKE_FLAGS) \
		$(CACHE_MAKE_FLAGS)

test-bch: bch-tables-check $(BCH_FULL_BIN) $(BCH_FORMAL_BIN)
	mkdir -p $(BCH_BUILD_DIR)/coverage
	$(BCH_FULL_BIN) $(BCH_RUN_FLAGS) +coverage_file=$(BCH_BUILD_DIR)/coverage/full.dat
	$(BCH_FORMAL_BIN) $(BCH_RUN_FLAGS) +coverage_file=$(BCH_BUILD_DIR)/coverage/formal.dat

# Coverage data, from the runs of test-bch or made here when older than the bench
$(BCH_BUILD_DIR)/coverage/full.dat: $(BCH_FULL_BIN)
	mkdir -p $(dir $@)
	-$(BCH_FULL_BIN) $(BCH_RUN_FLAGS) +coverage_file=$@ > $(BCH_BUILD_DIR)/coverage/full.log
	@tail -n 1 $(BCH_BUILD_DIR)/coverage/full.log; test -f $@

$(BCH_BUILD_DIR)/coverage/formal.dat: $(BCH_FORMAL_BIN)
	mkdir -p $(dir $@)
	-$(BCH_FORMAL_BIN) $(BCH_RUN_FLAGS) +coverage_file=$@ > $(BCH_BUILD_DIR)/coverage/formal.log
	@tail -n 1 $(BCH_BUILD_DIR)/coverage/formal.log; test -f $@
