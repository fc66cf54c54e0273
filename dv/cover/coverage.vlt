`verilator_config
// Coverage exclusions of the RTL, the only place they are made. The assertion-only code
// in `ifndef SYNTHESIS regions is left out by assertions.vlt, which the build writes with
// assertion_lines.awk, since its line numbers move with every RTL edit.

// Simulation models of the PDK's SRAM macros, replaced by the macros themselves
coverage_off -file "*rtl/macros/*"

// Constant tables, generated and checked against their generators
coverage_off -file "*/rtl/dsn_gf_tables_pkg.sv"
coverage_off -file "*/rtl/dsn_rs_tables_pkg.sv"
