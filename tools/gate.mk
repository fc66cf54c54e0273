# Simulator commands of the gate-level runs (dv/gate/gate.mk)

# Four-state run of the from-X reset check: file list, seed, cycles of traffic. The
# cell models run without their specify blocks, so there is no timing and no notifier.
gate_reset_run = $(GATE_TIME) $(POPPY) sim -nospecify --timescale 1ns/1ps -f $(1) --top dsn_gate_reset_tb \
	--seed $(2) --threads 2 --build-threads $(JOBS) +traffic_cycles=$(3)

# Top-level testbench against a netlist: folder, file list in it. The netlist has no
# internal scopes, so the queue probe and its configuration file are left out.
gate_tb_build = cd $(1) && $(GATE_TIME) $(POPPY) verilate $(SIM_TB_VERILATOR_FLAGS) --Mdir . -f $(2) \
	$(abspath $(TB_CPP) $(TB_MODEL_CPP)) > verilate.log 2>&1 \
	|| { tail -20 verilate.log; exit 1; }; tail -1 verilate.log; \
	$(MAKE) -f Vdsn_fec.mk -j$(JOBS) Vdsn_fec > make.log 2>&1 || { tail -20 make.log; exit 1; }

# The same check on the RTL in make test (test-xstart): file list, seed, cycles of traffic.
# Registers and memories start at X, the simulator's default, and every assertion is on.
# One thread a run, because the full and the lite build run side by side.
xstart_run = $(POPPY) sim --timescale 1ns/1ps -f $(1) --top dsn_gate_reset_tb --seed $(2) \
	--threads 1 --build-threads 1 +traffic_cycles=$(3)

# Reports in a run log that mean a failure (an error, a failed assertion or a fatal stop):
# their number, and the first of them with the scope line that follows each
xstart_errors = grep -cE '^(ERROR|FATAL):' $(1)
xstart_error_lines = grep -m 20 -A1 -E '^(ERROR|FATAL):' $(1)
