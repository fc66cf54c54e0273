# Receive decode path at the formal size, in Verilator and in the project's simulator,
# included from the top Makefile

RXPATH_DIR   := dv/unit/rxpath
RXPATH_BUILD := $(BUILD)/rxpath
RXPATH_SEED  ?= 1
RXPATH_TOP   := dsn_rx_decode_path_tb

RXPATH_FILES = $(FORMAL_PATH_RTL) dv/formal/dsn_rx_decode_path_formal.sv $(RXPATH_DIR)/$(RXPATH_TOP).sv
RXPATH_BIN   := $(RXPATH_BUILD)/obj/V$(RXPATH_TOP)

.PHONY: test-rxpath rxpath-verilator rxpath-sim

$(RXPATH_BIN): $(RXPATH_FILES) $(RXPATH_DIR)/unit.mk
	mkdir -p $(RXPATH_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique \
		--top-module $(RXPATH_TOP) --Mdir $(RXPATH_BUILD)/obj $(RXPATH_FILES) \
		> $(RXPATH_BUILD)/build.log 2>&1 || { tail -n 30 $(RXPATH_BUILD)/build.log; exit 1; }

$(RXPATH_BUILD)/files.f: $(RXPATH_FILES) $(RXPATH_DIR)/unit.mk
	@mkdir -p $(RXPATH_BUILD)
	@printf '%s\n' $(RXPATH_FILES) > $@

# Each run must print its own closing line, which a crash or a failed assertion never does
rxpath-verilator: $(RXPATH_BIN)
	$(RXPATH_BIN) +verilator+rand+reset+2 +verilator+seed+$(RXPATH_SEED) | tee $(RXPATH_BUILD)/verilator.log; \
	status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed$$' $(RXPATH_BUILD)/verilator.log

rxpath-sim: $(RXPATH_BUILD)/files.f
	@if [ -z '$(value sim_run)' ]; then echo "rxpath-sim: tools/flow.mk defines no sim_run"; exit 1; fi
	$(call sim_run,$(RXPATH_BUILD)/files.f,$(RXPATH_TOP),$(RXPATH_SEED)) | tee $(RXPATH_BUILD)/sim.log; \
	status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed$$' $(RXPATH_BUILD)/sim.log

# Both simulators run, and the last line counts each as one test
test-rxpath:
	@passed=0; failed=0; \
	for run in rxpath-verilator rxpath-sim; do \
	  if $(MAKE) --no-print-directory $$run; then passed=$$((passed + 1)); echo "PASS $$run"; \
	  else failed=$$((failed + 1)); echo "FAIL $$run"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
