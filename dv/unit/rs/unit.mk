# RS codec unit testbench

RS_BUILD_DIR := build/rs
RS_SEED ?= 1
RS_FRAMES ?= 24
VERILATOR ?= verilator
PYTHON ?= python3

RS_RTL := \
	rtl/dsn_fec_pkg.sv \
	rtl/dsn_rs_tables_pkg.sv \
	rtl/dsn_rs_pkg.sv \
	rtl/dsn_rs_encoder.sv \
	rtl/dsn_rs_syndrome.sv \
	rtl/dsn_rs_bm.sv \
	rtl/dsn_rs_chien.sv \
	rtl/dsn_rs_correct.sv \
	rtl/dsn_rs_decoder.sv

RS_TB := dv/unit/rs/rs_unit_top.sv
RS_HARNESS := dv/unit/rs/tb_rs.cpp
RS_OPT := OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

.PHONY: test-rs

RS_VECTORS := $(RS_BUILD_DIR)/vectors-$(RS_SEED)-$(RS_FRAMES).txt

RS_BIN := $(RS_BUILD_DIR)/obj/Vrs_unit_top
RS_RUN_FLAGS = +vectors=$(RS_VECTORS) +seed=$(RS_SEED) +verilator+seed+$(RS_SEED) +verilator+rand+reset+2
RS_COVERAGE_DATA := $(RS_BUILD_DIR)/coverage/rs.dat

test-rs: $(RS_BIN) $(RS_VECTORS)
	mkdir -p $(RS_BUILD_DIR)/coverage
	$(RS_BIN) $(RS_RUN_FLAGS) +coverage_file=$(RS_COVERAGE_DATA)

# Coverage data, from the run of test-rs or made here when older than the bench
$(RS_COVERAGE_DATA): $(RS_BIN) $(RS_VECTORS)
	mkdir -p $(dir $@)
	-$(RS_BIN) $(RS_RUN_FLAGS) +coverage_file=$@ > $(RS_BUILD_DIR)/coverage/rs.log
	@tail -n 1 $(RS_BUILD_DIR)/coverage/rs.log; test -f $@

# One thread for the field library's compiled kernels, to stay within two jobs
$(RS_VECTORS): dv/unit/rs/gen_rs_vectors.py
	mkdir -p $(RS_BUILD_DIR)
	NUMBA_NUM_THREADS=1 $(PYTHON) dv/unit/rs/gen_rs_vectors.py --seed $(RS_SEED) \
		--frames $(RS_FRAMES) $@.tmp
	mv $@.tmp $@

# Loops stay rolled because the unrolled constant multipliers take minutes to compile
$(RS_BIN): $(RS_RTL) $(RS_TB) $(RS_HARNESS) $(COVER_VLT)
	mkdir -p $(RS_BUILD_DIR)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
		$(COVER_FLAGS) -Wno-fatal --unroll-count 4 --unroll-stmts 100 --top-module rs_unit_top -Mdir $(RS_BUILD_DIR)/obj \
		$(RS_RTL) $(RS_TB) $(abspath $(RS_HARNESS))
	$(MAKE) -C $(RS_BUILD_DIR)/obj -f Vrs_unit_top.mk $(call pool_jobs,$(JOBS)) $(RS_OPT) $(CACHE_MAKE_FLAGS)
