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

test-rs: $(RS_BUILD_DIR)/obj/Vrs_unit_top $(RS_VECTORS)
	$(RS_BUILD_DIR)/obj/Vrs_unit_top +vectors=$(RS_VECTORS) +seed=$(RS_SEED) \
		+verilator+seed+$(RS_SEED) +verilator+rand+reset+2

# One thread for the field library's compiled kernels, to stay within two jobs
$(RS_VECTORS): dv/unit/rs/gen_rs_vectors.py
	mkdir -p $(RS_BUILD_DIR)
	NUMBA_NUM_THREADS=1 $(PYTHON) dv/unit/rs/gen_rs_vectors.py --seed $(RS_SEED) \
		--frames $(RS_FRAMES) $@.tmp
	mv $@.tmp $@

# Loops stay rolled because the unrolled constant multipliers take minutes to compile
$(RS_BUILD_DIR)/obj/Vrs_unit_top: $(RS_RTL) $(RS_TB) $(RS_HARNESS)
	mkdir -p $(RS_BUILD_DIR)
	$(VERILATOR) --cc --exe --build -j 1 --assert --x-assign unique --x-initial unique \
		-Wno-fatal --unroll-count 4 --unroll-stmts 100 --top-module rs_unit_top -Mdir $(RS_BUILD_DIR)/obj \
		-MAKEFLAGS "$(RS_OPT)" $(RS_RTL) $(RS_TB) $(abspath $(RS_HARNESS))
