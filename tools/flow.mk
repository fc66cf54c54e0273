# Commands of the vendor flow: elaboration checks, synthesis and simulation

GATESYN ?= gatesyn
POPPY   ?= poppy

ELAB_BLACKBOXES := syn/cells/asap7_blackboxes.v
ELAB_OPTIONS    := --rules chip --no-latches --ours $(ELAB_BLACKBOXES) --empty-blackboxes \
                   --blackbox ICGx1_ASAP7_75t_R --blackbox fakeram7_256x256 --blackbox fakeram7_256x32 \
                   --blackbox fakeram7_64x256

.PHONY: elab elab-full elab-lite

elab: elab-full elab-lite

# A read past the end of an array (SV-276) is x in simulation and any value in the
# netlist, so it fails the check like a latch does
ELAB_PAST_END := SV-276

elab_checks = test -f $(BUILD)/elab/$(1)_latch.txt || { echo "elab: no latch list"; exit 1; }; \
	! grep -q . $(BUILD)/elab/$(1)_latch.txt || { echo "elab: latches found"; \
	  cat $(BUILD)/elab/$(1)_latch.txt; exit 1; }; \
	! grep -q '$(ELAB_PAST_END)' $(BUILD)/elab/$(1).log || { echo "elab: reads past the end of an array"; \
	  grep '$(ELAB_PAST_END)' $(BUILD)/elab/$(1).log; exit 1; }

elab-full:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/full_latch.txt
	$(GATESYN) lint --top $(TOP) $(ELAB_OPTIONS) --lists $(BUILD)/elab/full_ -f rtl/dsn_fec_syn.f \
	  > $(BUILD)/elab/full.log 2>&1; status=$$?; cat $(BUILD)/elab/full.log; exit $$status
	@$(call elab_checks,full)

elab-lite:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/lite_latch.txt
	$(GATESYN) lint --top $(TOP) $(ELAB_OPTIONS) --lists $(BUILD)/elab/lite_ -D DSN_LITE -f rtl/dsn_fec_lite_syn.f \
	  > $(BUILD)/elab/lite.log 2>&1; status=$$?; cat $(BUILD)/elab/lite.log; exit $$status
	@$(call elab_checks,lite)

# Synthesis at the slow corner

LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

SYN_BUILD     := $(BUILD)/syn_flow
SYN_FILE_LIST ?= rtl/dsn_fec_syn.f
SYN_SDC       := syn/constraints.sdc
SYN_THREADS   ?= 4

# Cell libraries first, since the first file sets the time unit, then the macros
ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_FILES = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
                  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
                  $(ASAP7_LIB_DIR)/fakeram7_64x256.lib

SYN_UNITS := dsn_bch_decoder dsn_syndrome_store dsn_window_scheduler dsn_window_memory \
             dsn_rx_aligner dsn_rx_deframer dsn_tx_framer dsn_sc_encoder dsn_sc_arrival \
             dsn_rs_decoder dsn_rs_encoder dsn_rx_deskew

# Units laid out at the formal size, through wrappers that give the unit its port types
# at that size. Each takes its own file list for synthesis and the equivalence reference.
SYN_FORMAL_UNITS := dsn_syndrome_store_formal dsn_window_scheduler_formal
$(foreach unit,$(SYN_FORMAL_UNITS),$(eval SYN_FILES_$(unit) := syn/formal/dsn_units_formal.f))
syn_files = $(or $(SYN_FILES_$(1)),$(SYN_FILE_LIST))

# Parameters that the top gives a unit where they differ from the unit's defaults, so that
# a unit alone is built as the top instantiates it. make synth checks this.
SYN_PARAMS_dsn_window_scheduler := OUTSTANDING=32

# Command put before each run of a large unit and of the assembled top, such as a lock
# where several people share a machine
SYN_LOCK ?=
SYN_LARGE_UNITS := dsn_syndrome_store dsn_window_scheduler dsn_window_memory dsn_sc_encoder dsn_rx_rs_stage \
                   dsn_sc_arrival dsn_rs_decoder
# Folders of unit netlists of other builds that the top may take where they match
SYN_UNITS_FROM ?=

SYN_COMMA := ,
SYN_SPACE := $(subst ,, )

SYN_RUN  = SYNTH_LIB_FILES="$(SYNTH_LIB_FILES)" $(GATESYN) tools/synth.tcl
SYN_ELAB = $(GATESYN) elab --keep-hier --as-synthesis $(addprefix --lib ,$(SYNTH_LIB_FILES))
SYN_SAME = tclsh tools/same_modules.tcl
SYN_TOP_BUILD = $(SYN_BUILD)/$(TOP)

# What a unit netlist depends on besides its elaboration: script, constraints, libraries
syn_inputs = cksum tools/synth.tcl $(SYN_SDC) $(SYNTH_LIB_FILES) > $(1)

.PHONY: synth synth-units

# The whole top, built in parts. Each unit is synthesized alone (synth-unit-NAME), the
# top with the units as black boxes, and the assembled netlist is timed as one design
# with the top's constraints, so that paths across unit borders count. A unit is taken
# as it stands where its own elaboration still matches the one of the top and its
# script, constraints and libraries are unchanged, and built again where not.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYN_TOP_BUILD)
	mkdir -p $(SYN_TOP_BUILD)/glue
	$(SYN_ELAB) --top $(TOP) -o $(SYN_TOP_BUILD)/elaborated.v -f $(SYN_FILE_LIST) \
	  > $(SYN_TOP_BUILD)/elab.log 2>&1 || { tail -20 $(SYN_TOP_BUILD)/elab.log; exit 1; }
	$(call syn_inputs,$(SYN_TOP_BUILD)/inputs.txt)
	@units=""; : > $(SYN_TOP_BUILD)/units.txt; \
	for unit in $(SYN_UNITS); do \
	  grep -q "^module $$unit(" $(SYN_TOP_BUILD)/elaborated.v || continue; \
	  units="$$units $$unit"; \
	  own=$(SYN_BUILD)/units/$$unit; found=""; \
	  for folder in $(SYN_BUILD)/units $(SYN_UNITS_FROM); do \
	    if [ -f $$folder/$$unit/$$unit.v ] && cmp -s $$folder/$$unit/inputs.txt $(SYN_TOP_BUILD)/inputs.txt \
	       && $(SYN_SAME) $$folder/$$unit/elaborated.v $(SYN_TOP_BUILD)/elaborated.v; then \
	      found=$$folder/$$unit/$$unit.v; break; \
	    fi; \
	  done; \
	  if [ -z "$$found" ]; then \
	    $(MAKE) --no-print-directory synth-unit-$$unit || exit 1; \
	    $(SYN_SAME) $$own/elaborated.v $(SYN_TOP_BUILD)/elaborated.v || exit 1; \
	    found=$$own/$$unit.v; \
	  fi; \
	  echo $$found >> $(SYN_TOP_BUILD)/units.txt; \
	done; \
	echo "synth: glue of $(TOP) with black boxes$$units"; \
	SYNTH_BLACKBOXES="$$units" $(SYN_RUN) $(TOP) $(SYN_TOP_BUILD)/elaborated.v $(SYN_SDC) \
	  $(SYN_TOP_BUILD)/glue $(SYN_THREADS) > $(SYN_TOP_BUILD)/glue/synth.log 2>&1 \
	  || { tail -20 $(SYN_TOP_BUILD)/glue/synth.log; exit 1; }
	$(SYN_LOCK) env SYNTH_LIB_FILES="$(SYNTH_LIB_FILES)" $(GATESYN) tools/assemble.tcl $(TOP) $(SYN_SDC) \
	  $(SYN_TOP_BUILD) $(SYN_TOP_BUILD)/glue/$(TOP).v $(SYN_TOP_BUILD)/units.txt $(SYN_THREADS) \
	  > $(SYN_TOP_BUILD)/assemble.log 2>&1 || { tail -20 $(SYN_TOP_BUILD)/assemble.log; exit 1; }
	sed -n '/^==== results/,/^==== cells/p' $(SYN_TOP_BUILD)/assemble.log

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

# The lite build in a folder of its own. Units that elaborate the same as in the full
# build are taken from the full build's folder, and the others are synthesized again.
SYN_LITE_FILE_LIST := rtl/dsn_fec_lite_syn.f
SYN_LITE_BUILD     ?= $(BUILD)/syn_lite

.PHONY: synth-lite

synth-lite:
	$(MAKE) --no-print-directory synth SYN_FILE_LIST=$(SYN_LITE_FILE_LIST) SYN_BUILD=$(SYN_LITE_BUILD) \
	  SYN_UNITS_FROM="$(SYN_BUILD)/units $(SYN_UNITS_FROM)"

# The elaboration and the input sums written beside the netlist tell make synth what the
# netlist was built from
synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYN_BUILD)/units/$*
	mkdir -p $(SYN_BUILD)/units/$*
	$(SYN_ELAB) --top $* $(addprefix -G ,$(SYN_PARAMS_$*)) -o $(SYN_BUILD)/units/$*/elaborated.v \
	  -f $(call syn_files,$*) > $(SYN_BUILD)/units/$*/elab.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/units/$*/elab.log; exit 1; }
	$(call syn_inputs,$(SYN_BUILD)/units/$*/inputs.txt)
	$(if $(filter $*,$(SYN_LARGE_UNITS)),$(SYN_LOCK)) env SYNTH_PARAMETERS="$(SYN_PARAMS_$*)" $(SYN_RUN) $* $(call syn_files,$*) $(SYN_SDC) \
	  $(SYN_BUILD)/units/$* $(SYN_THREADS) > $(SYN_BUILD)/units/$*/synth.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/units/$*/synth.log; exit 1; }
	sed -n '/^==== results/,/^==== cells/p' $(SYN_BUILD)/units/$*/synth.log

# Layout of one unit under the stock OpenROAD flow scripts, with the router in
# place of openroad. The flow copies the unit's gate netlist in its synth step.
# Later calls name the copied netlist and SDC as old (-o), or the flow would
# redo every stage.

PNR_UNIT    ?= dsn_bch_decoder
PNR_STAGE   ?= finish
PNR_CORES   ?= 4
PNR_WORK     = $(abspath $(SYN_BUILD)/pnr)
PNR_RESULTS  = $(PNR_WORK)/results/asap7/$(PNR_UNIT)/base
PNR_NETLIST  = $(abspath $(SYN_BUILD)/units/$(PNR_UNIT)/$(PNR_UNIT).v)

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
           DESIGN_NAME=$(PNR_UNIT) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
           OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-only pnr-checks

pnr: synth-unit-$(PNR_UNIT)
	$(MAKE) --no-print-directory pnr-only

pnr-only:
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	rm -rf $(PNR_WORK)/results/asap7/$(PNR_UNIT) $(PNR_WORK)/logs/asap7/$(PNR_UNIT) \
	  $(PNR_WORK)/reports/asap7/$(PNR_UNIT) $(PNR_WORK)/objects/asap7/$(PNR_UNIT)
	$(PNR_FLOW) synth
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_STAGE)
	@if [ "$(PNR_STAGE)" = finish ]; then $(MAKE) --no-print-directory pnr-checks; fi

# Fails on a missing figure, an unrouted net, a router DRC violation or a
# negative setup, hold, recovery or removal slack at either corner
pnr-checks:
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc run \
	  RUN_SCRIPT=$(abspath syn/layout_checks.tcl) RUN_LOG_NAME_STEM=layout_checks > /dev/null
	@grep '^layout_checks' $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base/layout_checks.log
	@grep -h 'Number of violations' $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base/5_2_route.log | tail -1
	tclsh syn/layout_summary.tcl $(PNR_WORK)/logs/asap7 $(PNR_UNIT)

# Every unit, smallest first, each to a finished layout, its checks and its
# equivalence proof. A unit that fails is recorded and the next one started;
# the summary at the end fails on any of them.
PNR_UNITS ?= dsn_regs dsn_err_inserter dsn_bch_decoder dsn_rx_aligner dsn_syndrome_store_formal \
             dsn_rx_deframer dsn_window_scheduler_formal dsn_tx_rs_stage dsn_tx_framer dsn_rx_deskew \
             dsn_sc_encoder dsn_rx_rs_stage dsn_sc_arrival dsn_window_memory

.PHONY: pnr-units pnr-summary

pnr-units:
	@mkdir -p $(SYN_BUILD)
	@: > $(SYN_BUILD)/pnr_units.txt
	@for unit in $(PNR_UNITS); do \
	  echo "pnr-units: $$unit $$(date -u +%H:%M)"; \
	  if $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit > $(SYN_BUILD)/pnr_$$unit.log 2>&1; \
	  then layout=pass; else layout=fail; fi; \
	  if $(MAKE) --no-print-directory equiv PNR_UNIT=$$unit > $(SYN_BUILD)/equiv_$$unit.log 2>&1; \
	  then proof=pass; else proof=fail; fi; \
	  echo "$$unit layout $$layout equiv $$proof" | tee -a $(SYN_BUILD)/pnr_units.txt; \
	done
	$(MAKE) --no-print-directory pnr-summary
	@! grep -q fail $(SYN_BUILD)/pnr_units.txt

pnr-summary:
	tclsh syn/layout_summary.tcl $(PNR_WORK)/logs/asap7 $(PNR_UNITS)

# Equivalence of the routed netlist of PNR_UNIT with its RTL. The checker
# refuses inputs in its own folder, so they go one folder below it.

EQ_DIR     = $(abspath $(SYN_BUILD)/eqcheck/$(PNR_UNIT))
EQ_STAGES  = $(abspath $(SYN_BUILD)/units/$(PNR_UNIT)/stages)
EQ_WALL    ?= 1200

.PHONY: equiv

equiv:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr first"; exit 1; }
	@test -d $(EQ_STAGES) || { echo "equiv: no synthesis stages in $(EQ_STAGES)"; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	SYNTH_LIB_FILES="$(SYNTH_LIB_FILES)" $(GATESYN) ref --top $(PNR_UNIT) \
	  $(addprefix --lib ,$(SYNTH_LIB_FILES)) --findings $(EQ_DIR)/in/ref.findings \
	  -o $(EQ_DIR)/in/ref.v -f $(call syn_files,$(PNR_UNIT)) > $(EQ_DIR)/ref.log 2>&1
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(EQ_STAGES) $(EQ_DIR)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_UNIT)'"; \
	  echo "verilog_design2_top: '$(PNR_UNIT)'"; \
	  echo "liberty_files: [$(subst $(SYN_SPACE),$(SYN_COMMA) ,$(strip $(SYNTH_LIB_FILES)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(SYN_THREADS)"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "report_json: 'eqcheck.json'"; \
	} > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -5 eqcheck.log; echo "eqcheck exit $$status"; exit $$status

# Simulator command for the formal wrappers' concurrent assertions: file list, top, seed
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3)

# Top-level testbench in the simulator
include tools/sim.mk
include tools/gate.mk
