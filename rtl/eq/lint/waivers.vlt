`verilator_config
// The package holds the full set of widths and constants; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_pkg.sv"
// The cycle functions all take LANES, although the first boundary does not depend on it
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/lth_eq_pkg.sv" -match "*lanes*"
