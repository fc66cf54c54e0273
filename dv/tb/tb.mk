# Top-level testbench, included from the top Makefile

TB_DIR        := dv/tb
ifeq ($(TB_COVERAGE),1)
TB_BUILD      := $(BUILD)/tb/cov
TB_LITE_BUILD := $(BUILD)/tb_lite/cov
else
TB_BUILD      := $(BUILD)/tb
TB_LITE_BUILD := $(BUILD)/tb_lite
endif
TB_VERILATOR  ?= verilator
TB_CXX        ?= g++
TB_SEED       ?= 1
TB_SCALE      ?= 1
TB_COVERAGE   ?= 0

TB_MODEL_CPP := $(wildcard dv/model/dsn_*.cpp)
TB_CHECK_CPP := $(TB_DIR)/tb_check.cpp
TB_CPP       := $(TB_DIR)/tb_main.cpp $(TB_DIR)/tb_bench.cpp $(wildcard $(TB_DIR)/tb_tests*.cpp) $(TB_CHECK_CPP) \
	$(TB_DIR)/tb_probe.cpp
TB_VLT       := $(TB_DIR)/tb_probe.vlt
TB_DEPS      := $(TB_CPP) $(wildcard $(TB_DIR)/*.h) dv/model/dsn_model.h $(TB_MODEL_CPP) $(TB_DIR)/tb.mk

TB_INCLUDES := -I$(abspath $(TB_DIR)) -I$(abspath dv/model) -I$(abspath include)

TB_VERILATOR_FLAGS := --cc --exe --assert \
	--x-assign unique --x-initial unique -Wno-fatal \
	--top-module dsn_fec -o Vdsn_fec \
	-CFLAGS "-O2 -std=c++17 $(TB_INCLUDES)"

TB_MAKE_FLAGS := -j$(JOBS) OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

ifeq ($(TB_COVERAGE),1)
TB_VERILATOR_FLAGS += --coverage-line --coverage-user
TB_COVERAGE_RUN = --coverage-dir $(abspath $(1))/coverage
endif

TB_KNOWN     := $(TB_DIR)/known_issues.txt
TB_RUN_FLAGS := --seed $(TB_SEED) --known $(TB_KNOWN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

TB_BIN      := $(TB_BUILD)/Vdsn_fec
TB_LITE_BIN := $(TB_LITE_BUILD)/Vdsn_fec
TB_SELFTEST := $(TB_BUILD)/tb_selftest

# Sources named in a file list and in the lists it includes
tb_list_sources = $(shell cat $(1) $$(sed -n 's/^-f //p' $(1)) 2>/dev/null | sed -n 's/^-f //p' | xargs cat 2>/dev/null; \
	cat $(1) $$(sed -n 's/^-f //p' $(1)) 2>/dev/null | grep '\.sv$$')
TB_RTL_SOURCES      = $(sort $(filter %.sv,$(call tb_list_sources,$(RTL_F))))
TB_RTL_LITE_SOURCES = $(sort $(filter %.sv,$(call tb_list_sources,$(RTL_LITE_F))))

.PHONY: test-top test-top-long test-top-full test-top-lite tb-build tb-selftest coverage-top

tb-build: $(TB_BIN) $(TB_LITE_BIN)

# The design is verilated again only when the RTL changes. The testbench sources are
# compiled by the generated makefile, which tracks their headers.
$(TB_BUILD)/Vdsn_fec.mk: $(RTL_F) $(TB_RTL_SOURCES) $(TB_VLT)
	mkdir -p $(TB_BUILD)/coverage
	$(TB_VERILATOR) $(TB_VERILATOR_FLAGS) --Mdir $(TB_BUILD) $(TB_VLT) -f $(RTL_F) \
		$(abspath $(TB_CPP) $(TB_MODEL_CPP))

$(TB_LITE_BUILD)/Vdsn_fec.mk: $(RTL_LITE_F) $(TB_RTL_LITE_SOURCES) $(TB_VLT)
	mkdir -p $(TB_LITE_BUILD)/coverage
	$(TB_VERILATOR) $(TB_VERILATOR_FLAGS) +define+DSN_LITE -CFLAGS -DDSN_LITE --Mdir $(TB_LITE_BUILD) \
		$(TB_VLT) -f $(RTL_LITE_F) $(abspath $(TB_CPP) $(TB_MODEL_CPP))

$(TB_BIN): $(TB_BUILD)/Vdsn_fec.mk $(TB_DEPS)
	$(MAKE) -C $(TB_BUILD) -f Vdsn_fec.mk $(TB_MAKE_FLAGS) Vdsn_fec

$(TB_LITE_BIN): $(TB_LITE_BUILD)/Vdsn_fec.mk $(TB_DEPS)
	$(MAKE) -C $(TB_LITE_BUILD) -f Vdsn_fec.mk $(TB_MAKE_FLAGS) Vdsn_fec

# Checks of the checkers against the model, no design needed
$(TB_SELFTEST): $(TB_DIR)/tb_selftest.cpp $(TB_CHECK_CPP) $(TB_MODEL_CPP) $(wildcard $(TB_DIR)/*.h) dv/model/dsn_model.h
	mkdir -p $(TB_BUILD)
	$(TB_CXX) -O2 -std=c++17 $(TB_INCLUDES) -o $@ $(TB_DIR)/tb_selftest.cpp $(TB_CHECK_CPP) $(TB_MODEL_CPP)

tb-selftest: $(TB_SELFTEST)
	$(TB_SELFTEST)

# Each step prints its wall-clock time
tb_timed = start=$$(date +%s); $(2); status=$$?; \
	echo "$(1) took $$(( $$(date +%s) - start )) s"; exit $$status

test-top-full: $(TB_BIN)
	@$(call tb_timed,full run,($(TB_BIN) --ci $(TB_RUN_FLAGS) --scale $(TB_SCALE) \
		$(call TB_COVERAGE_RUN,$(TB_BUILD)) | tee $(TB_BUILD)/ci.log; exit $${PIPESTATUS[0]}))

test-top-lite: $(TB_LITE_BIN)
	@$(call tb_timed,lite run,($(TB_LITE_BIN) --ci $(TB_RUN_FLAGS) --scale $(TB_SCALE) \
		$(call TB_COVERAGE_RUN,$(TB_LITE_BUILD)) | tee $(TB_LITE_BUILD)/ci.log; exit $${PIPESTATUS[0]}))

# One closing line for both builds, which the test summary reads
TB_SUM = /^[0-9]+ known issues failed as listed$$/ { known += $$1 } \
	/^[0-9]+ passed, [0-9]+ failed$$/ { passed += $$1; failed += $$3; closed++ } \
	END { if (closed != 2) print "a run ended without its closing line"; \
	      print known + 0 " known issues failed as listed"; \
	      print "top: " passed + 0 " passed, " failed + (closed != 2) " failed"; exit closed != 2 }

# Builds one after the other, then both runs side by side
test-top: tb-selftest
	@$(call tb_timed,full build,$(MAKE) --no-print-directory $(TB_BIN))
	@$(call tb_timed,lite build,$(MAKE) --no-print-directory $(TB_LITE_BIN))
	@rm -f $(TB_BUILD)/ci.log $(TB_LITE_BUILD)/ci.log; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j2 -Otarget test-top-full test-top-lite; status=$$?; \
	echo "both runs took $$(( $$(date +%s) - start )) s"; \
	awk '$(TB_SUM)' $(TB_BUILD)/ci.log $(TB_LITE_BUILD)/ci.log || status=1; exit $$status

# Line and branch coverage of the RTL over the CI set of both builds. The figures are
# reported, not judged, so a failing test or a low figure still exits 0.
TB_COVERAGE_DIR := $(BUILD)/tb/cov/coverage

coverage-top:
	@$(call tb_timed,coverage builds,$(MAKE) --no-print-directory -j2 TB_COVERAGE=1 \
		$(BUILD)/tb/cov/Vdsn_fec $(BUILD)/tb_lite/cov/Vdsn_fec)
	rm -f $(BUILD)/tb/cov/coverage/*.dat $(BUILD)/tb_lite/cov/coverage/*.dat
	-@$(MAKE) --no-print-directory -k -j2 -Otarget TB_COVERAGE=1 test-top-full test-top-lite
	@ls $(BUILD)/tb/cov/coverage/*.dat $(BUILD)/tb_lite/cov/coverage/*.dat > /dev/null
	verilator_coverage --filter-type 'line|branch' --write $(TB_COVERAGE_DIR)/merged.dat \
		--write-info $(TB_COVERAGE_DIR)/merged.info \
		$(BUILD)/tb/cov/coverage/*.dat $(BUILD)/tb_lite/cov/coverage/*.dat
	awk -f $(TB_DIR)/coverage_summary.awk $(TB_COVERAGE_DIR)/merged.info > $(TB_COVERAGE_DIR)/summary.txt
	@cat $(TB_COVERAGE_DIR)/summary.txt

test-top-long: $(TB_BIN)
	$(TB_BIN) --long $(TB_RUN_FLAGS) --scale $(TB_SCALE)
