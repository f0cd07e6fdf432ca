`verilator_config
// The package holds the formats and figures of every unit; this bench uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/lth_eq_pkg.sv" -match "*lanes*"

// The saturation test presets the counters in a quiet cycle
lint_off -rule MULTIDRIVEN -file "*rtl/eq/lth_eq_regs_stats.sv" -match "*u_stats*"
