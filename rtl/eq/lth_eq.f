rtl/eq/lth_eq_pkg.sv
rtl/eq/lth_eq_twiddle_pkg.sv
rtl/common/lth_delay_mem.sv
rtl/eq/lth_eq_ingress.sv
rtl/eq/lth_eq_fft.sv
rtl/eq/lth_eq_filter.sv
rtl/eq/lth_eq_pol_tracker.sv
rtl/eq/lth_eq_adapt.sv
rtl/eq/lth_eq_regs.sv
rtl/eq/lth_eq.sv
