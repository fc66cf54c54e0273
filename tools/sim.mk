# Top-level testbench in Poppy, through its Verilator-compatible flow. The testbench
# variables come from dv/tb/tb.mk, which is read later, so they appear in recipes only.
# SIM_TB_CONFIG is full or lite.

SIM_TB_CONFIG ?= full
SIM_TB_DIR    ?= $(BUILD)/sim_tb/$(SIM_TB_CONFIG)
SIM_TB_BIN     = $(SIM_TB_DIR)/Vdsn_fec
SIM_TB_FLAGS   = $(if $(filter lite,$(SIM_TB_CONFIG)),+define+DSN_LITE -CFLAGS -DDSN_LITE -f $(RTL_LITE_F),-f $(RTL_F))

# The simulator counts no coverage, so its build leaves out the coverage options. Its
# generated model has no scope table, so the testbench is built without the queue probe.
SIM_TB_VERILATOR_FLAGS = $(filter-out $(COVER_FLAGS),$(TB_VERILATOR_FLAGS)) -CFLAGS -DTB_NO_SCOPE_TABLE

.PHONY: tb-build-sim test-top-sim

tb-build-sim:
	rm -rf $(SIM_TB_DIR)
	mkdir -p $(SIM_TB_DIR)
	$(POPPY) verilate $(SIM_TB_VERILATOR_FLAGS) --Mdir $(SIM_TB_DIR) $(TB_VLT) $(SIM_TB_FLAGS) \
		$(abspath $(TB_CPP) $(TB_MODEL_CPP))
	$(MAKE) -C $(SIM_TB_DIR) -f Vdsn_fec.mk -j$(JOBS) $(if $(SIM_OBJCACHE),OBJCACHE=$(SIM_OBJCACHE)) Vdsn_fec

# The CI set, with the known-issue list of the Verilator runs. SIM_RUN_JOBS above 1 runs
# one process per test, that many at once, the longest first, as TB_RUN_JOBS does.
SIM_RUN_JOBS ?= 1

test-top-sim: tb-build-sim
	@$(call tb_timed,simulator run,($(if $(filter-out 1,$(SIM_RUN_JOBS)),$(PYTHON) dv/scripts/run_parallel.py \
		--jobs $(SIM_RUN_JOBS) --logs $(SIM_TB_DIR)/runs --first "$(TB_RUN_FIRST)" $(SIM_TB_BIN),$(SIM_TB_BIN) --ci) \
		$(TB_RUN_FLAGS) | tee $(SIM_TB_DIR)/ci.log; exit $${PIPESTATUS[0]}))
