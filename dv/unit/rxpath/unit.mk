# Receive decode path at the formal size, in Verilator and in the project's simulator,
# included from the top Makefile

RXPATH_DIR   := dv/unit/rxpath
RXPATH_BUILD := $(BUILD)/rxpath
RXPATH_SEED  ?= 1
RXPATH_TOP   := dsn_rx_decode_path_tb

RXPATH_LINKS := dv/formal/links
RXPATH_BORDERS := $(RXPATH_LINKS)/dsn_border_arrival_window.sv $(RXPATH_LINKS)/dsn_border_arrival_store.sv \
	$(RXPATH_LINKS)/dsn_border_sched_store.sv $(RXPATH_LINKS)/dsn_border_decoder_sched.sv \
	$(RXPATH_LINKS)/dsn_border_sched_window.sv
RXPATH_FILES = $(RXPATH_LINKS)/dsn_link_pkg.sv $(FORMAL_PATH_RTL) dv/formal/dsn_rx_decode_path_formal.sv \
	$(RXPATH_BORDERS) $(RXPATH_DIR)/dsn_rx_decode_path_binds.sv $(RXPATH_DIR)/$(RXPATH_TOP).sv
RXPATH_BIN   := $(RXPATH_BUILD)/obj/V$(RXPATH_TOP)

.PHONY: test-rxpath rxpath-verilator rxpath-sim

$(RXPATH_BIN): $(RXPATH_FILES) $(RXPATH_LINKS)/dsn_link_defs.svh $(RXPATH_DIR)/unit.mk
	mkdir -p $(RXPATH_BUILD)
	OBJCACHE=$(OBJCACHE) $(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		-I$(RXPATH_LINKS) --top-module $(RXPATH_TOP) --Mdir $(RXPATH_BUILD)/obj $(RXPATH_FILES) \
		> $(RXPATH_BUILD)/build.log 2>&1 || { tail -n 30 $(RXPATH_BUILD)/build.log; exit 1; }

$(RXPATH_BUILD)/files.f: $(RXPATH_FILES) $(RXPATH_DIR)/unit.mk
	@mkdir -p $(RXPATH_BUILD)
	@printf '%s\n' +incdir+$(RXPATH_LINKS) $(RXPATH_FILES) > $@

# Each run must print its own closing line, which a crash or a failed assertion never does
rxpath-verilator: $(RXPATH_BIN)
	$(RXPATH_BIN) +verilator+rand+reset+2 +verilator+seed+$(RXPATH_SEED) 2>&1 | tee $(RXPATH_BUILD)/verilator.log; \
	status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed$$' $(RXPATH_BUILD)/verilator.log

rxpath-sim: $(RXPATH_BUILD)/files.f
	@if [ -z '$(value sim_run)' ]; then echo "rxpath-sim: tools/flow.mk defines no sim_run"; exit 1; fi
	$(call sim_run,$(RXPATH_BUILD)/files.f,$(RXPATH_TOP),$(RXPATH_SEED)) 2>&1 | tee $(RXPATH_BUILD)/sim.log; \
	status=$${PIPESTATUS[0]}; [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed$$' $(RXPATH_BUILD)/sim.log

# Both simulators run, each counted as one test. A run listed in known_issues.txt counts as
# known when the bench's own checks passed and every error, with the line after it, holds one
# of its texts, and
# a listed run that passes fails the suite, so that the list stays true.
RXPATH_KNOWN := $(RXPATH_DIR)/known_issues.txt

rxpath_known = line=$$(grep "^$(1) " $(RXPATH_KNOWN)); [ -n "$$line" ] || exit 1; \
	texts=$$(echo "$$line" | grep -o '"[^"]*"' | tr -d '"'); \
	grep -q '^1 passed, 0 failed$$' $(2) || exit 1; \
	awk '/ERROR|%Error|FAIL/ { line = $$0; getline next_line; print line " " next_line }' $(2) | while read -r error; do \
	  match=0; while read -r text; do case "$$error" in *"$$text"*) match=1;; esac; done <<< "$$texts"; \
	  [ $$match -eq 1 ] || exit 1; done

test-rxpath:
	@passed=0; failed=0; known=0; \
	for run in verilator sim; do \
	  if $(MAKE) --no-print-directory rxpath-$$run; then \
	    if grep -q "^$$run " $(RXPATH_KNOWN); then failed=$$((failed + 1)); echo "FAIL rxpath-$$run passes but is listed as a known issue"; \
	    else passed=$$((passed + 1)); echo "PASS rxpath-$$run"; fi; \
	  elif ( $(call rxpath_known,$$run,$(RXPATH_BUILD)/$$run.log) ); then \
	    known=$$((known + 1)); echo "KNOWN rxpath-$$run"; \
	  else failed=$$((failed + 1)); echo "FAIL rxpath-$$run"; fi; \
	done; \
	echo "$$known known issues failed as listed"; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The test against the planted faults of faults.tsv, each on a copy of the tree under
# $(BUILD)/rxpath-faults, or only the ids in FAULTS. Outside make test.
.PHONY: rxpath-faults
rxpath-faults:
	$(PYTHON) $(RXPATH_DIR)/run_faults.py $(BUILD) $(JOBS) $(FAULTS)
