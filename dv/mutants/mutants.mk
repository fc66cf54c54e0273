# Mutation runs, included from the top Makefile after the testbench includes

MUTANT_JOBS    ?= 2
MUTANT_TIMEOUT ?= 3600
MUTANT_UNITS   ?=
MUTANT_IDS     ?=
MUTANT_PYTHON  ?= $(or $(PYTHON),python3)

.PHONY: mutants mutant-build mutant-run

# The rows take slots of the job pool of a parallel make, MUTANT_JOBS at most
mutants:
	+$(MUTANT_PYTHON) dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" --ids "$(MUTANT_IDS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

# One bench of a mutant copy. MUTANT_BENCH is the row's test target, and MUTANT_TESTS the
# top-level test names or the decode core's case numbers. The unit benches are built
# without coverage counters, which no row reads.
MUTANT_BENCH ?=
MUTANT_TESTS ?=
MUTANT_SCALE ?= 0.75
MUTANT_CCACHE = $(if $(shell command -v ccache 2>/dev/null),ccache)
MUTANT_UNIT   = $(MAKE) --no-print-directory COVER_FLAGS= CORE_COVER_SV= JOBS=1 \
	VERILATOR="$(VERILATOR) --output-groups 0" $(if $(MUTANT_CCACHE),OBJCACHE=ccache VK_PCH_I_FAST= VK_PCH_I_SLOW=)

# The top-level bench is built in the simulator, whose build is far cheaper than
# Verilator's and outweighs its slower run for the short tests that the rows name.
mutant_top_dir = $(BUILD)/mutant_tb/$(1)
mutant_top_bin = $(call mutant_top_dir,$(1))/Vdsn_fec

mutant-build:
ifeq ($(MUTANT_BENCH),test-bch)
	$(MUTANT_UNIT) $(BCH_FULL_BIN) $(BCH_FORMAL_BIN)
else ifeq ($(MUTANT_BENCH),test-rs)
	$(MUTANT_UNIT) $(RS_BIN) $(RS_VECTORS)
else ifeq ($(MUTANT_BENCH),test-core)
	$(MUTANT_UNIT) $(CORE_BIN)
else ifneq ($(filter test-top-lite test-top-full,$(MUTANT_BENCH)),)
	$(MAKE) --no-print-directory tb-build-sim JOBS=1 SIM_TB_CONFIG=$(MUTANT_BENCH:test-top-%=%) \
		SIM_TB_DIR=$(call mutant_top_dir,$(MUTANT_BENCH:test-top-%=%)) \
		SIM_OBJCACHE=$(MUTANT_CCACHE)
else
	@echo "mutant-build: no bench $(MUTANT_BENCH)"; exit 1
endif

mutant-run:
ifeq ($(MUTANT_BENCH),test-bch)
	$(MUTANT_UNIT) test-bch
else ifeq ($(MUTANT_BENCH),test-rs)
	$(MUTANT_UNIT) test-rs
else ifeq ($(MUTANT_BENCH),test-core)
	@status=0; for case in $(or $(MUTANT_TESTS),all); do \
	  [ $$case = all ] && unset CORE_CASE || export CORE_CASE=$$case; \
	  $(CORE_BIN) $(CORE_RUN_FLAGS) || status=1; \
	done; exit $$status
else ifneq ($(filter test-top-lite test-top-full,$(MUTANT_BENCH)),)
	@test -n "$(MUTANT_TESTS)" || { echo "mutant-run: no tests named"; exit 1; }
	$(call mutant_top_bin,$(MUTANT_BENCH:test-top-%=%)) $(TB_RUN_FLAGS) --scale $(MUTANT_SCALE) $(MUTANT_TESTS)
else
	@echo "mutant-run: no bench $(MUTANT_BENCH)"; exit 1
endif
