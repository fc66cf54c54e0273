# Mutation runs, included from the top Makefile after the testbench include

MUTANT_JOBS ?= 3
MUTANT_TIMEOUT ?= 3600
MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_PYTHON ?= $(or $(PYTHON),python3)

.PHONY: mutants mutant-tb mutant-top

mutants:
	$(MUTANT_PYTHON) dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" --ids "$(MUTANT_IDS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --build-jobs $(JOBS) --simulator $(MUTANT_SIM)

# Top-level testbench of one mutant copy. A mutant needs one build and a few tests, so the
# build is made for build time. MUTANT_SIM=sim builds it in the team's simulator
# (tb-build-sim, tools/sim.mk), whose build takes minutes less than Verilator's. With
# MUTANT_SIM=verilator the generated model is compiled by clang at -O1 where it is
# installed. Cached objects are reused where the sources are unchanged. MUTANT_TB_CONFIG
# is lite, which leaves out the RS codec and the error inserter, or full.
MUTANT_SIM       ?= sim
MUTANT_TB_CONFIG ?= lite
MUTANT_TB_DIR     = $(BUILD)/mutant_tb/$(MUTANT_TB_CONFIG)
MUTANT_TB_BIN     = $(MUTANT_TB_DIR)/Vdsn_fec
MUTANT_CXX       ?= $(firstword $(foreach compiler,clang++ clang++-19 clang++-14,\
	$(shell command -v $(compiler) 2>/dev/null)) g++)
MUTANT_OBJCACHE  ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
MUTANT_TESTS     ?=

ifeq ($(MUTANT_TB_CONFIG),lite)
MUTANT_TB_LIST    = $(RTL_LITE_F)
MUTANT_TB_DEFINES = +define+DSN_LITE
MUTANT_TB_CFLAGS  = -DDSN_LITE
else
MUTANT_TB_LIST    = $(RTL_F)
endif

# The cache keys on paths relative to the copy, so that every copy shares it
MUTANT_CACHE_DIR ?= $(abspath $(BUILD))/ccache
MUTANT_CACHE_ENV  = CCACHE_DIR=$(MUTANT_CACHE_DIR) CCACHE_BASEDIR=$(CURDIR) \
	CCACHE_NOHASHDIR=1 CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

mutant-tb:
ifeq ($(MUTANT_SIM),sim)
	$(MUTANT_CACHE_ENV) $(MAKE) --no-print-directory tb-build-sim SIM_TB_CONFIG=$(MUTANT_TB_CONFIG) \
		SIM_TB_DIR=$(MUTANT_TB_DIR) SIM_OBJCACHE=$(MUTANT_OBJCACHE)
else
	rm -rf $(MUTANT_TB_DIR)
	mkdir -p $(MUTANT_TB_DIR)
	$(TB_VERILATOR) $(filter-out $(COVER_FLAGS),$(TB_VERILATOR_FLAGS)) $(MUTANT_TB_DEFINES) \
		--Mdir $(MUTANT_TB_DIR) $(TB_VLT) -f $(MUTANT_TB_LIST) $(abspath $(TB_CPP) $(TB_MODEL_CPP))
	$(MUTANT_CACHE_ENV) $(MAKE) -C $(MUTANT_TB_DIR) -f Vdsn_fec.mk -j$(JOBS) \
		CXX=$(MUTANT_CXX) OBJCACHE=$(MUTANT_OBJCACHE) OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
		VM_USER_CFLAGS="-std=c++17 $(TB_INCLUDES) $(MUTANT_TB_CFLAGS)" Vdsn_fec
endif

mutant-top:
	@test -n "$(MUTANT_TESTS)" || { echo "mutant-top: no tests named in MUTANT_TESTS"; exit 1; }
	$(MUTANT_TB_BIN) $(TB_RUN_FLAGS) $(MUTANT_TESTS)
