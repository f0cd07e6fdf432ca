`verilator_config
// The package holds the full set of formats and constants; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_twiddle_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/lth_eq_pkg.sv" -match "*'lanes'*"
