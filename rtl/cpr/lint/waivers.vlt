`verilator_config
// The package holds the full set of formats and constants; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/cpr/lth_pkg.sv"
