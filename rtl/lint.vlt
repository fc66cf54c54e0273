`verilator_config
// Waivers for Verilator -Wall, each with its reason

// The package holds constants for every build and every unit, and no build reads them all.
lint_off -rule UNUSEDPARAM -file "*/dsn_fec_pkg.sv"

// The synchronized resets are also sampled by the assertions' disable iff, which Verilator
// counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/dsn_reset_sync.sv"
