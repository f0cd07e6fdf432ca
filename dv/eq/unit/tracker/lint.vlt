`verilator_config
// The shared package holds every unit's constants; one unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lth_eq_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/lth_eq_pkg.sv" -match "*'lanes'*"
