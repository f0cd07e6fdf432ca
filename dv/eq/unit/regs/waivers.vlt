`verilator_config
// The saturation test presets the counters in a quiet cycle
lint_off -rule MULTIDRIVEN -file "*rtl/eq/lth_eq_regs_stats.sv" -match "*u_stats*"
