rtl/eq/lth_eq_pkg.sv
rtl/eq/lth_eq_twiddle_pkg.sv
rtl/eq/lth_eq_adapt_pkg.sv
rtl/eq/lth_eq_tracker_pkg.sv
rtl/common/lth_delay_mem.sv
rtl/eq/lth_eq_ingress.sv
rtl/eq/lth_eq_fft_butterfly.sv
rtl/eq/lth_eq_fft_column.sv
rtl/eq/lth_eq_fft.sv
rtl/eq/lth_eq_filter_bin.sv
rtl/eq/lth_eq_filter.sv
rtl/eq/lth_eq_sum_tree.sv
rtl/eq/lth_eq_tracker_lane.sv
rtl/eq/lth_eq_tracker_loop.sv
rtl/eq/lth_eq_monitor.sv
rtl/eq/lth_eq_pol_tracker.sv
rtl/eq/lth_eq_adapt_acc.sv
rtl/eq/lth_eq_adapt_dft.sv
rtl/eq/lth_eq_adapt.sv
rtl/eq/lth_eq_regs_stats.sv
rtl/eq/lth_eq_regs.sv
rtl/eq/lth_eq.sv
