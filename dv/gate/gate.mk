# Gate-level simulation of the synthesized top, outside CI like make pnr, and the from-X
# reset check of the RTL that make test runs

# The netlist is the one make synth assembles: the glue netlist of the top and the unit
# netlists that units.txt names, whose relative paths start at GATE_ROOT. The RTL that
# stands in for units in the testbench builds comes from GATE_RTL_ROOT, which must be the
# tree the netlist was synthesized from.
# GATE_CONFIG is full or lite, and must match the build of the netlist.
GATE_CONFIG   ?= full
GATE_BUILD    := $(BUILD)/gate
GATE_NETLIST  ?= $(SYN_BUILD)/$(TOP)
GATE_ROOT     ?= .
GATE_RTL_ROOT ?= .
GATE_TEST     ?= loop_ber1e-3_full
GATE_SCALE    ?= 1
GATE_TRAFFIC  ?= 5000
GATE_SEED     ?= 1
# Address space limit of each build and run, in kB, and the command that reports the
# peak resident memory of each. The testbench build reserves about five times the memory
# it uses, so the limit is well above the resident peaks.
GATE_MEMORY   ?= 40000000
GATE_TIME     ?= /usr/bin/time -f '%e s wall, %M kB peak'

GATE_GLUE      = $(abspath $(GATE_NETLIST)/glue/$(TOP).v)
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS   := $(abspath rtl/macros/fakeram7_256x256.sv rtl/macros/fakeram7_256x32.sv \
                   rtl/macros/fakeram7_64x256.sv)

# The testbench builds take our own models of the sequential cells in place of the kit's,
# whose flops update in the active region and race the RTL flops of a part that sit on a
# clock gated in the netlist. The reset check keeps the kit's models.
GATE_TB_CELLS  = $(foreach file,$(GATE_CELLS),$(if $(findstring _SEQ_RVT_,$(file)),,$(file))) \
                 $(abspath dv/gate/asap7_seq_models.v)

# The whole netlist does not fit in memory in one testbench build, so the top-level test
# runs once for each part below. A part takes the glue netlist and the netlists of its
# units, and RTL for the other units. Every unit of units.txt must be in exactly one part.
# The lite build has no RS codecs, so its misc part is one unit smaller and it has no
# rsdecoder part.
GATE_LITE_ABSENT := dsn_rs_encoder dsn_rs_decoder
GATE_ABSENT       = $(if $(filter lite,$(GATE_CONFIG)),$(GATE_LITE_ABSENT))
GATE_FILE_LIST    = $(if $(filter lite,$(GATE_CONFIG)),$(SYN_LITE_FILE_LIST),rtl/dsn_fec_syn.f)
GATE_PART_UNITS_misc      := dsn_bch_decoder dsn_tx_framer dsn_rs_encoder dsn_rx_deframer dsn_rx_aligner
GATE_PART_UNITS_scheduler := dsn_window_scheduler
GATE_PART_UNITS_memory    := dsn_window_memory
GATE_PART_UNITS_store     := dsn_syndrome_store
GATE_PART_UNITS_arrival   := dsn_sc_arrival
GATE_PART_UNITS_encoder   := dsn_sc_encoder
GATE_PART_UNITS_rsdecoder := dsn_rs_decoder
GATE_EVERY_PART := misc scheduler memory store arrival encoder rsdecoder
$(foreach part,$(GATE_EVERY_PART),$(eval GATE_UNITS_$(part) = $$(filter-out $$(GATE_ABSENT),$$(GATE_PART_UNITS_$(part)))))
GATE_ALL_PARTS  = $(foreach part,$(GATE_EVERY_PART),$(if $(GATE_UNITS_$(part)),$(part)))
GATE_PARTS     ?= $(GATE_ALL_PARTS)

# Parameters that the top gives a unit, for a unit built from RTL
GATE_PARAMS = $(foreach unit,$(SYN_UNITS),$(foreach setting,$(SYN_PARAMS_$(unit)),$(unit):$(setting)))

gate_timed = start=$$(date +%s); $(2); status=$$?; echo "$(1) took $$(( $$(date +%s) - start )) s"; exit $$status

.PHONY: gate-sim gate-sim-lite gate-netlist gate-reset gate-reset-lite gate-reset-rtl \
	$(addprefix gate-test-,$(GATE_EVERY_PART))

gate-sim: gate-netlist
	@status=0; \
	for target in gate-reset $(addprefix gate-test-,$(GATE_PARTS)); do \
	  $(MAKE) --no-print-directory $$target || { status=1; echo "gate-sim: $$target failed"; }; \
	done; \
	for unit in $(foreach part,$(filter-out $(GATE_PARTS),$(GATE_ALL_PARTS)),$(GATE_UNITS_$(part))); do \
	  echo "gate-sim: $$unit ran in the reset check only, not in a testbench run"; \
	done; \
	if [ $$status = 0 ]; then echo "gate-sim: passed"; else echo "gate-sim: failed"; fi; exit $$status

# Fails plainly on a missing netlist, unit netlist or cell model, and on a unit of the
# parts that the unit list leaves out. The unit list is replaced in one step, because
# parts can run side by side (make -j2 gate-test-NAME ...).
gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gate-sim: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "gate-sim: no cell models $$file"; exit 1; }; done
	@test -f $(GATE_GLUE) || { echo "gate-sim: no netlist $(GATE_GLUE), run make synth"; exit 1; }
	@test -f $(GATE_NETLIST)/units.txt || { echo "gate-sim: no unit list $(GATE_NETLIST)/units.txt"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@: > $(GATE_BUILD)/units.txt.$$$$; \
	for path in $$(cat $(GATE_NETLIST)/units.txt); do \
	  case $$path in /*) ;; *) path=$(abspath $(GATE_ROOT))/$$path ;; esac; \
	  test -f $$path || { echo "gate-sim: no unit netlist $$path"; exit 1; }; \
	  echo $$path >> $(GATE_BUILD)/units.txt.$$$$; \
	done; \
	mv $(GATE_BUILD)/units.txt.$$$$ $(GATE_BUILD)/units.txt; \
	for unit in $$(sed 's|.*/||; s|\.v$$||' $(GATE_BUILD)/units.txt); do \
	  parts=0; for taken in $(foreach part,$(GATE_ALL_PARTS),$(GATE_UNITS_$(part))); do \
	    [ $$taken = $$unit ] && parts=$$((parts + 1)); done; \
	  [ $$parts = 1 ] || { echo "gate-sim: unit $$unit is in $$parts parts, not one"; exit 1; }; \
	done; \
	for unit in $(foreach part,$(GATE_ALL_PARTS),$(GATE_UNITS_$(part))); do \
	  grep -q "/$$unit\.v$$" $(GATE_BUILD)/units.txt || { echo "gate-sim: no netlist of unit $$unit in $(GATE_NETLIST)/units.txt"; exit 1; }; \
	done
	@echo "gate-sim: netlist $(GATE_GLUE) with $$(wc -l < $(GATE_BUILD)/units.txt) unit netlists"

# Whole netlist from an unknown state, with the cells' timing off
gate-reset: gate-netlist
	rm -rf $(GATE_BUILD)/reset
	mkdir -p $(GATE_BUILD)/reset
	printf '%s\n' $(GATE_CELLS) $(GATE_MACROS) $(GATE_GLUE) > $(GATE_BUILD)/reset/files.f
	cat $(GATE_BUILD)/units.txt >> $(GATE_BUILD)/reset/files.f
	echo $(abspath dv/gate/dsn_gate_reset_tb.sv) >> $(GATE_BUILD)/reset/files.f
	@ulimit -v $(GATE_MEMORY); cd $(GATE_BUILD)/reset && \
	$(call gate_timed,reset check,($(call gate_reset_run,files.f,$(GATE_SEED),$(GATE_TRAFFIC)) \
	  > reset.log 2>&1; status=$$?; cat reset.log; exit $$status))
	@grep -q '^gate reset: passed$$' $(GATE_BUILD)/reset/reset.log || { echo "gate-reset: no pass line"; exit 1; }

# The same runs on the netlist of make synth-lite
GATE_LITE = GATE_CONFIG=lite GATE_NETLIST=$(SYN_LITE_BUILD)/$(TOP) GATE_BUILD=$(BUILD)/gate_lite

gate-reset-lite:
	$(MAKE) --no-print-directory gate-reset $(GATE_LITE)

gate-sim-lite:
	$(MAKE) --no-print-directory gate-sim $(GATE_LITE)

# The same check on the RTL of GATE_RTL_ROOT, to tell the netlist's unknowns from the
# design's. It is not part of make gate-sim.
gate-reset-rtl:
	rm -rf $(GATE_BUILD)/reset_rtl
	mkdir -p $(GATE_BUILD)/reset_rtl
	@ulimit -v $(GATE_MEMORY); cd $(GATE_RTL_ROOT) && \
	$(call gate_timed,RTL reset check,($(call gate_reset_run,rtl/dsn_fec.f $(abspath dv/gate/dsn_gate_reset_tb.sv),$(GATE_SEED),$(GATE_TRAFFIC)) \
	  > $(abspath $(GATE_BUILD))/reset_rtl/reset.log 2>&1; status=$$?; \
	  grep -v 'Time:' $(abspath $(GATE_BUILD))/reset_rtl/reset.log | sort | uniq -c | sort -rn | head -20; exit $$status))
	@grep -q '^gate reset: passed$$' $(GATE_BUILD)/reset_rtl/reset.log || { echo "gate-reset-rtl: no pass line"; exit 1; }

# One top-level test on the part's netlists, and the closing line of exactly one pass
$(addprefix gate-test-,$(GATE_EVERY_PART)): gate-test-%: gate-netlist
	@test -n "$(GATE_UNITS_$*)" || { echo "gate-test-$*: the $(GATE_CONFIG) build has no unit of this part"; exit 1; }
	rm -rf $(GATE_BUILD)/$*
	dv/gate/gate_files.sh $(GATE_BUILD)/$* $(GATE_RTL_ROOT) $(GATE_FILE_LIST) $(GATE_GLUE) $(GATE_BUILD)/units.txt \
	  "$(GATE_UNITS_$*)" $(GATE_PARAMS)
	printf '%s\n' $(GATE_TB_CELLS) $(GATE_MACROS) >> $(GATE_BUILD)/$*/files.f
	$(if $(filter lite,$(GATE_CONFIG)),echo '-CFLAGS -DDSN_LITE' >> $(GATE_BUILD)/$*/files.f)
	@ulimit -v $(GATE_MEMORY); $(call gate_timed,$* build,$(call gate_tb_build,$(GATE_BUILD)/$*,files.f))
	@ulimit -v $(GATE_MEMORY); \
	$(call gate_timed,$* run,($(GATE_TIME) $(GATE_BUILD)/$*/Vdsn_fec $(GATE_TEST) --seed $(GATE_SEED) --scale $(GATE_SCALE) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) | tee $(GATE_BUILD)/$*/test.log; exit $${PIPESTATUS[0]}))
	@grep -q '^1 passed, 0 failed$$' $(GATE_BUILD)/$*/test.log || { echo "gate-test-$*: no pass line"; exit 1; }

# The reset check on the RTL of both builds from an unknown state, as part of make test.
# Reset, the first register reads and a short stretch of looped-back traffic run with
# every assertion on. A build passes only with a clean exit, no error report, no unknown
# control output after reset and the pass line. The traffic is long enough for the
# receiver to lock and deliver client words, so the decode core has given out and cleared
# its first syndrome sets, and the store's gate check is live for most of the run.
XSTART_BUILD   := $(BUILD)/xstart
XSTART_CONFIGS := full lite
XSTART_FILES_full := $(RTL_F)
XSTART_FILES_lite := $(RTL_LITE_F)
XSTART_TB      := dv/gate/dsn_gate_reset_tb.sv
XSTART_TRAFFIC ?= 5000
XSTART_SEED    ?= 1
# Wall-clock limit of one run in seconds. A run takes under a minute alone.
XSTART_WALL    ?= 900

.PHONY: test-xstart $(addprefix xstart-,$(XSTART_CONFIGS))

test-xstart:
	@rm -rf $(XSTART_BUILD)
	@mkdir -p $(XSTART_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix xstart-,$(XSTART_CONFIGS)); \
	echo "from-X runs took $$(( $$(date +%s) - start )) s"; \
	passed=0; failed=0; \
	for config in $(XSTART_CONFIGS); do \
	  if grep -qx PASS $(XSTART_BUILD)/$$config.result 2>/dev/null; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "xstart: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# One build: the run's log, its verdict in a result file and one line of figures
$(addprefix xstart-,$(XSTART_CONFIGS)): xstart-%:
	@mkdir -p $(XSTART_BUILD)
	@log=$(XSTART_BUILD)/$*.log; \
	TIMEFORMAT='%R s wall, %U s user'; \
	{ time (ulimit -v $(GATE_MEMORY); timeout $(XSTART_WALL) \
	  $(call xstart_run,$(XSTART_FILES_$*) $(XSTART_TB),$(XSTART_SEED),$(XSTART_TRAFFIC)) > $$log 2>&1); } \
	  2> $(XSTART_BUILD)/$*.time; \
	status=$$?; \
	errors=$$($(call xstart_errors,$$log)); \
	passline=$$(grep -c '^gate reset: passed$$' $$log); \
	if [ $$status = 0 ] && [ "$$errors" = 0 ] && [ "$$passline" = 1 ]; then \
	  verdict=PASS; \
	else \
	  verdict="FAIL (exit $$status, $$errors error reports, $$passline pass lines)"; \
	fi; \
	echo "$$verdict" > $(XSTART_BUILD)/$*.result; \
	grep '^gate reset: ' $$log | grep -v 'passed$$' | sed 's/^gate reset: /xstart $*: /'; \
	if [ "$$verdict" != PASS ]; then \
	  $(call xstart_error_lines,$$log); grep -m 20 '^cycle ' $$log; \
	  [ "$$passline" = 1 ] || tail -n 5 $$log; \
	fi; \
	echo "xstart $*: $$verdict, $$(cat $(XSTART_BUILD)/$*.time)"; \
	[ "$$verdict" = PASS ]
