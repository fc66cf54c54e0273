# Formal proofs and the simulation run of their concurrent forms, included from the top Makefile

FORMAL_DIR       := dv/formal
FORMAL_BUILD     := $(BUILD)/formal
FORMAL_JOBS      ?= 2
FORMAL_TIMEOUT   ?= 900
SBY              ?= sby
FORMAL_VERILATOR ?= $(or $(VERILATOR),verilator)

# Proofs run by the formal target, each as UNIT.TASK of dv/formal/dsn_UNIT.sby. They
# start in this order, the longest first, so that no long proof is left to run alone.
FORMAL_PROOFS := \
	rx_lane_reassembly.small \
	window_departure.first_arrival \
	store_queue.target_first \
	window_departure.latency_127 \
	tx_client_fifo.depth_8 \
	syndrome_store.bounded_first \
	sched_route.settled_5 \
	window_departure.latency_64 \
	bch_decoder.decode_formal \
	window_departure.latency_100 \
	bch_decoder.order_full \
	window_rmw.small \
	sched_route.settled_cover \
	reset_sync.stages_2 \
	reset_sync.stages_3 \
	sched_issue.row_formal \
	sched_issue.row_full \
	sched_issue.row_cover \
	rx_lane_fifo.small \
	rx_lane_fifo.small_cover \
	rx_lane_reassembly.small_cover

# Proofs left out of the formal target: the production-size decoder, the store queue at a
# smaller depth and with other targets, the unbounded store proofs, the departure proof left
# free, and the router to a greater depth
FORMAL_SLOW_PROOFS := \
	bch_decoder.decode_full \
	store_queue.small_first \
	store_queue.target_last \
	store_queue.target_free \
	syndrome_store.target_first \
	syndrome_store.target_last \
	syndrome_store.target_free \
	window_departure.latency_any \
	sched_route.settled_8

FORMAL_SIM_RTL := \
	rtl/dsn_fec_pkg.sv \
	rtl/dsn_gf_tables_pkg.sv \
	rtl/dsn_bch_gf_pkg.sv \
	rtl/dsn_bch_locator_t2.sv \
	rtl/dsn_bch_locator_t3.sv \
	rtl/dsn_bch_decoder.sv \
	rtl/dsn_reset_sync.sv \
	rtl/macros/fakeram7_256x256.sv \
	rtl/macros/fakeram7_256x32.sv \
	rtl/macros/fakeram7_64x256.sv \
	rtl/dsn_ram_sp.sv \
	rtl/dsn_tx_client_fifo.sv \
	rtl/dsn_rx_lane_fifo.sv \
	rtl/dsn_rx_lane_reassembly.sv \
	rtl/dsn_sched_pkg.sv \
	rtl/dsn_sched_issue.sv \
	rtl/dsn_sched_route.sv \
	rtl/dsn_clock_gate.sv \
	rtl/dsn_store_merge.sv \
	rtl/dsn_store_queue.sv \
	rtl/dsn_store_lane.sv \
	rtl/dsn_syndrome_store.sv \
	rtl/dsn_window_rmw.sv \
	rtl/dsn_window_departure.sv \
	$(FORMAL_DIR)/dsn_bch_decoder_props.sv \
	$(FORMAL_DIR)/dsn_store_queue_props.sv \
	$(FORMAL_DIR)/dsn_syndrome_store_props.sv \
	$(FORMAL_DIR)/dsn_window_rmw_props.sv \
	$(FORMAL_DIR)/dsn_window_departure_props.sv \
	$(FORMAL_DIR)/dsn_tx_client_fifo_props.sv \
	$(FORMAL_DIR)/dsn_rx_lane_reassembly_props.sv \
	$(FORMAL_DIR)/dsn_reset_sync_props.sv \
	$(FORMAL_DIR)/dsn_sched_issue_props.sv \
	$(FORMAL_DIR)/dsn_sched_route_props.sv \
	$(FORMAL_DIR)/dsn_formal_sim_tb.sv

FORMAL_SIM_SEED ?= 1
FORMAL_SIM_BIN  := $(FORMAL_BUILD)/sim/obj/Vdsn_formal_sim_tb

FORMAL_RESULTS := $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(proof).result) \
	$(FORMAL_BUILD)/sim.result $(FORMAL_BUILD)/sim-sv.result

.PHONY: formal formal-slow formal-sim formal-sim-sv

# Every proof runs even when another fails, and the last line sums them
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(call pool_jobs,$(FORMAL_JOBS)) $(FORMAL_RESULTS)
	@$(call formal_summary,$(FORMAL_RESULTS))

formal-slow:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(foreach proof,$(FORMAL_SLOW_PROOFS),$(FORMAL_BUILD)/$(proof).result)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j$(FORMAL_JOBS) FORMAL_TIMEOUT=1800 \
		$(foreach proof,$(FORMAL_SLOW_PROOFS),$(FORMAL_BUILD)/$(proof).result)
	@$(call formal_summary,$(foreach proof,$(FORMAL_SLOW_PROOFS),$(FORMAL_BUILD)/$(proof).result))

# A proof passes only when sby exits 0 and reports PASS; anything else, a time-out included, fails
$(FORMAL_BUILD)/%.result:
	@proof=$*; unit=$${proof%%.*}; task=$${proof#*.}; \
	log=$(FORMAL_BUILD)/$$proof.log; start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$$proof \
		$(FORMAL_DIR)/dsn_$$unit.sby $$task > $$log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "DONE (PASS" $$log; then \
	  verdict="PASS"; \
	elif [ $$status -eq 124 ]; then \
	  verdict="FAIL (time-out after $(FORMAL_TIMEOUT) s)"; \
	else \
	  verdict="FAIL ($$(grep -o 'DONE ([A-Z]*' $$log | tail -n 1 | cut -c7-), exit $$status)"; \
	fi; \
	echo "$$verdict $$proof $${seconds}s" | tee $@

$(FORMAL_SIM_BIN): $(FORMAL_SIM_RTL)
	mkdir -p $(FORMAL_BUILD)/sim
	$(FORMAL_VERILATOR) --binary --timing --assert -j 2 -Wno-fatal \
		--top-module dsn_formal_sim_tb --Mdir $(FORMAL_BUILD)/sim/obj $(FORMAL_SIM_RTL) \
		> $(FORMAL_BUILD)/sim/build.log 2>&1 || { tail -n 20 $(FORMAL_BUILD)/sim/build.log; exit 1; }

formal-sim: $(FORMAL_SIM_BIN)
	$(FORMAL_SIM_BIN) +verilator+seed+$(FORMAL_SIM_SEED)

$(FORMAL_BUILD)/sim.result:
	@mkdir -p $(FORMAL_BUILD)/sim
	@if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-sim > $(FORMAL_BUILD)/sim/run.log 2>&1 \
	    && grep -q "corrected" $(FORMAL_BUILD)/sim/run.log \
	    && ! grep -q "%Error" $(FORMAL_BUILD)/sim/run.log; then \
	  echo "PASS sim" | tee $@; \
	else \
	  tail -n 5 $(FORMAL_BUILD)/sim/run.log; echo "FAIL sim" | tee $@; \
	fi

# The concurrent forms once more in the project's simulator, whose command line tools/flow.mk
# gives as the function sim_run (file list, top, seed). Every register starts at X there.
$(FORMAL_BUILD)/sim/files.f: $(FORMAL_SIM_RTL)
	@mkdir -p $(FORMAL_BUILD)/sim
	@printf '%s\n' $(FORMAL_SIM_RTL) > $@

formal-sim-sv: $(FORMAL_BUILD)/sim/files.f
	@if [ -z '$(value sim_run)' ]; then echo "formal-sim-sv: tools/flow.mk defines no sim_run"; exit 1; fi
	$(call sim_run,$(FORMAL_BUILD)/sim/files.f,dsn_formal_sim_tb,$(FORMAL_SIM_SEED))

$(FORMAL_BUILD)/sim-sv.result:
	@mkdir -p $(FORMAL_BUILD)/sim
	@if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-sim-sv > $(FORMAL_BUILD)/sim/run-sv.log 2>&1 \
	    && grep -q "corrected" $(FORMAL_BUILD)/sim/run-sv.log; then \
	  echo "PASS sim-sv" | tee $@; \
	else \
	  tail -n 5 $(FORMAL_BUILD)/sim/run-sv.log; echo "FAIL sim-sv" | tee $@; \
	fi

# A missing result file counts as a failure
define formal_summary
passed=0; failed=0; \
for result in $(1); do \
  if [ -f $$result ] && grep -q "^PASS" $$result; then \
    passed=$$((passed + 1)); \
  else \
    failed=$$((failed + 1)); \
  fi; \
done; \
echo "$$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef
