`verilator_config
// The packages hold the formats of every unit; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_twiddle_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/lth_eq_pkg.sv" -match "*lanes*"
