# Top-level testbench, included from the top Makefile

# The CI binaries carry line, branch and cover-point counters, so that make coverage
# merges the data of the CI run instead of building and running everything again.
# TB_COVERAGE=0 builds plain binaries in folders of their own, for triage.
TB_DIR        := dv/tb
TB_COVERAGE   ?= 1
ifeq ($(TB_COVERAGE),1)
TB_BUILD      := $(BUILD)/tb
TB_LITE_BUILD := $(BUILD)/tb_lite
else
TB_BUILD      := $(BUILD)/tb_plain
TB_LITE_BUILD := $(BUILD)/tb_lite_plain
endif
TB_VERILATOR  ?= verilator
TB_CXX        ?= g++
TB_SEED       ?= 1
TB_SCALE      ?= 1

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
	-CFLAGS "-std=c++17 $(TB_INCLUDES)"

TB_MAKE_FLAGS := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

# Modules are kept apart instead of inlined into the top, so that the sixteen decoders,
# the store lanes and the window banks share their code. On the full build this took a
# third off the compile time, kept each compile job under 0.4 GB, and the three tests
# timed ran 7 to 22% faster. Both builds can then compile at once in one job pool.
TB_MODEL_FLAGS := -fno-inline

ifeq ($(TB_COVERAGE),1)
# Code that runs once at start-up is compiled without optimization, because gcc takes
# many minutes over the coverage tables at -O1. The testbench sources take OPT_FAST.
TB_MAKE_FLAGS := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
TB_VERILATOR_FLAGS += $(COVER_FLAGS)
TB_COVER_SV := $(COVER_SV)
TB_COVER_DEPS := $(COVER_SV) $(COVER_VLT)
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

.PHONY: test-top test-top-long test-top-full test-top-lite tb-build tb-selftest tb-ci-full tb-ci-lite

tb-build: $(TB_BIN) $(TB_LITE_BIN)

# The design is verilated again only when the RTL changes. The testbench sources are
# compiled by the generated makefile, which tracks their headers.
$(TB_BUILD)/Vdsn_fec.mk: $(RTL_F) $(TB_RTL_SOURCES) $(TB_VLT) $(TB_COVER_DEPS) $(TB_DIR)/tb.mk
	mkdir -p $(TB_BUILD)
	$(TB_VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_MODEL_FLAGS) --Mdir $(TB_BUILD) $(TB_VLT) -f $(RTL_F) $(TB_COVER_SV) \
		$(abspath $(TB_CPP) $(TB_MODEL_CPP))

$(TB_LITE_BUILD)/Vdsn_fec.mk: $(RTL_LITE_F) $(TB_RTL_LITE_SOURCES) $(TB_VLT) $(TB_COVER_DEPS) $(TB_DIR)/tb.mk
	mkdir -p $(TB_LITE_BUILD)
	$(TB_VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_MODEL_FLAGS) +define+DSN_LITE -CFLAGS -DDSN_LITE --Mdir $(TB_LITE_BUILD) \
		$(TB_VLT) -f $(RTL_LITE_F) $(TB_COVER_SV) $(abspath $(TB_CPP) $(TB_MODEL_CPP))

$(TB_BIN): $(TB_BUILD)/Vdsn_fec.mk $(TB_DEPS)
	$(MAKE) -C $(TB_BUILD) -f Vdsn_fec.mk $(call pool_jobs,$(JOBS)) $(TB_MAKE_FLAGS) $(CACHE_MAKE_FLAGS) Vdsn_fec

$(TB_LITE_BIN): $(TB_LITE_BUILD)/Vdsn_fec.mk $(TB_DEPS)
	$(MAKE) -C $(TB_LITE_BUILD) -f Vdsn_fec.mk $(call pool_jobs,$(JOBS)) $(TB_MAKE_FLAGS) $(CACHE_MAKE_FLAGS) Vdsn_fec

# Checks of the checkers against the model, no design needed
$(TB_SELFTEST): $(TB_DIR)/tb_selftest.cpp $(TB_CHECK_CPP) $(TB_MODEL_CPP) $(wildcard $(TB_DIR)/*.h) dv/model/dsn_model.h
	mkdir -p $(TB_BUILD)
	$(TB_CXX) -O2 -std=c++17 $(TB_INCLUDES) -o $@ $(TB_DIR)/tb_selftest.cpp $(TB_CHECK_CPP) $(TB_MODEL_CPP)

tb-selftest: $(TB_SELFTEST)
	$(TB_SELFTEST)

# Each step prints its wall-clock time
tb_timed = start=$$(date +%s); $(2); status=$$?; \
	echo "$(1) took $$(( $$(date +%s) - start )) s"; exit $$status

# TB_RUN_JOBS above 1 runs the CI set as one process per test, at most that many at once,
# the longest first. In a job pool (make -jN) a test starts only on a free slot of the pool.
# Each test seeds its own bench from its name, so the results are the same.
# TB_LITE_RUN_JOBS sets the number for the lite build.
TB_RUN_JOBS      ?= 1
TB_LITE_RUN_JOBS ?= $(TB_RUN_JOBS)
TB_RUN_FIRST := post_fec_4.5e-3 mode_switch_start mode_switch_middle mode_switch_last tx_mode_positions \
	lock_cold_staircase lock_cold_rs tx_multiframe rs_8_errors loop_ber4.5e-3_gapped align_offsets \
	lof_half_decoded_window loop_ber4.5e-3_full

# A run starts with an empty coverage folder and leaves a stamp there once it has
# printed its closing line, which make coverage takes as the data of the binary.
tb_ci_run = rm -rf $(1)/coverage; mkdir -p $(1)/coverage; start=$$(date +%s); \
	$(if $(filter-out 1,$(4)),$(PYTHON) dv/scripts/run_parallel.py --jobs $(4) \
	  --logs $(1)/runs --first "$(TB_RUN_FIRST)" $(3),$(3) --ci) \
	  $(TB_RUN_FLAGS) --scale $(TB_SCALE) $(call TB_COVERAGE_RUN,$(1)) | tee $(1)/ci.log; \
	status=$${PIPESTATUS[0]}; echo "$(2) took $$(( $$(date +%s) - start )) s"; \
	if grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' $(1)/ci.log; then touch $(1)/coverage/ci.done; fi; \
	exit $$status

test-top-full: $(TB_BIN)
	@$(call tb_ci_run,$(TB_BUILD),full run,$(TB_BIN),$(TB_RUN_JOBS))

test-top-lite: $(TB_LITE_BIN)
	@$(call tb_ci_run,$(TB_LITE_BUILD),lite run,$(TB_LITE_BIN),$(TB_LITE_RUN_JOBS))

# One closing line for both builds, which the test summary reads
TB_SUM = /^[0-9]+ known issues failed as listed$$/ { known += $$1 } \
	/^[0-9]+ passed, [0-9]+ failed$$/ { passed += $$1; failed += $$3; closed++ } \
	END { if (closed != 2) print "a run ended without its closing line"; \
	      print known + 0 " known issues failed as listed"; \
	      print "top: " passed + 0 " passed, " failed + (closed != 2) " failed"; exit closed != 2 }

# Both builds at once, and each run as soon as its own build is done. In a job pool
# (make -jN) the builds' compile jobs and the runs' tests share its slots.
tb-ci-full:
	@$(call tb_timed,full build,$(MAKE) --no-print-directory $(TB_BIN))
	@$(MAKE) --no-print-directory test-top-full

tb-ci-lite:
	@$(call tb_timed,lite build,$(MAKE) --no-print-directory $(TB_LITE_BIN))
	@$(MAKE) --no-print-directory test-top-lite

test-top: tb-selftest $(TB_COVER_DEPS)
	@rm -f $(TB_BUILD)/ci.log $(TB_LITE_BUILD)/ci.log; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(call pool_jobs,2) -Otarget tb-ci-full tb-ci-lite; status=$$?; \
	echo "builds and runs took $$(( $$(date +%s) - start )) s"; \
	awk '$(TB_SUM)' $(TB_BUILD)/ci.log $(TB_LITE_BUILD)/ci.log || status=1; exit $$status

# Coverage data of the CI runs. A run whose binary is newer than its stamp is made
# again. Failing tests leave their data, and make test reports them.
TB_COVERAGE_DATA := $(TB_BUILD)/coverage/ci.done $(TB_LITE_BUILD)/coverage/ci.done

$(TB_BUILD)/coverage/ci.done: $(TB_BIN)
	-@$(MAKE) --no-print-directory test-top-full > /dev/null; tail -n 2 $(TB_BUILD)/ci.log
	@test -f $@ || { echo "full run left no coverage data, see $(TB_BUILD)/ci.log"; exit 1; }

$(TB_LITE_BUILD)/coverage/ci.done: $(TB_LITE_BIN)
	-@$(MAKE) --no-print-directory test-top-lite > /dev/null; tail -n 2 $(TB_LITE_BUILD)/ci.log
	@test -f $@ || { echo "lite run left no coverage data, see $(TB_LITE_BUILD)/ci.log"; exit 1; }

test-top-long: $(TB_BIN) $(TB_LITE_BIN)
	@status=0; $(TB_BIN) --long $(TB_RUN_FLAGS) --scale $(TB_SCALE) || status=1; \
	$(TB_LITE_BIN) --long $(TB_RUN_FLAGS) --scale $(TB_SCALE) || status=1; \
	$(MAKE) --no-print-directory test-top-soak || status=1; exit $$status

# The random and stress tests of the CI set again on seeds that CI does not run, on both
# builds. Each build and seed is one run with its own log, and JOBS of them run at once
# (the slots of make -jN in a job pool). The mode switches need the RS codec, so they run
# on the full build alone.
# Seeds 23 and 41 were also run. Three of those runs flush the window in mid-period, and
# they run as tests of their own, two in the long set and one in the CI set.
TB_SOAK_SEEDS    ?= 11 37 59
TB_SOAK_TESTS    ?= loop_ber4.5e-3_full lof_half_decoded_window loop_ber4.5e-3_gapped line_stop_short \
	line_stop_at_t_stop line_stop_below_t_stop line_stop_after_freeze fas_errors_operating_point burst_1000 \
	reset_soft_both reset_tx_traffic reset_rx_traffic reset_rst_n_traffic passes_write burst_1000_parity \
	loop_ber1e-3_full loop_ber1e-3_gapped stall_pattern latency_random latency_line_stop loop_ber0_random_gaps \
	tx_backpressure oof_lof_relock mf_jump mf_lock_loss regs_first_access regs_irq_w1c regs_counters \
	regs_read_write regs_reset regs_pslverr
TB_SOAK_RS_TESTS ?= mode_switch_start mode_switch_middle mode_switch_last
TB_SOAK_DIR      := $(BUILD)/tb_soak
TB_SOAK_RUNS     := $(foreach seed,$(TB_SOAK_SEEDS),full.$(seed) lite.$(seed))

soak_build = $(word 1,$(subst ., ,$(1)))
soak_seed  = $(word 2,$(subst ., ,$(1)))

$(TB_SOAK_DIR)/%.status: FORCE
	@mkdir -p $(@D)
	@$(if $(filter full,$(call soak_build,$*)),$(TB_BIN),$(TB_LITE_BIN)) --seed $(call soak_seed,$*) \
	  --known $(TB_KNOWN) +verilator+rand+reset+2 +verilator+seed+$(call soak_seed,$*) \
	  $(TB_SOAK_TESTS) $(if $(filter full,$(call soak_build,$*)),$(TB_SOAK_RS_TESTS)) > $(@D)/$*.log 2>&1; \
	echo $$? > $@; echo "$(call soak_build,$*) build, seed $(call soak_seed,$*): $$(tail -n 1 $(@D)/$*.log)"

.PHONY: test-top-soak
test-top-soak: $(TB_BIN) $(TB_LITE_BIN)
	@rm -f $(TB_SOAK_DIR)/*.status
	@$(MAKE) --no-print-directory -k $(call pool_jobs,$(JOBS)) $(patsubst %,$(TB_SOAK_DIR)/%.status,$(TB_SOAK_RUNS))
	@status=0; for run in $(TB_SOAK_RUNS); do \
	  [ "$$(cat $(TB_SOAK_DIR)/$$run.status 2>/dev/null)" = 0 ] || { echo "$$run failed, see $(TB_SOAK_DIR)/$$run.log"; status=1; }; \
	done; exit $$status

# Deliberate checker faults for the flush rule, each run on a copy of the tree. Outside CI.
.PHONY: tb-flush-faults
tb-flush-faults:
	@$(PYTHON) dv/scripts/flush_faults.py --jobs $(JOBS)
