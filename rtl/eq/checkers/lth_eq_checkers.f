rtl/common/checkers/lth_delay_mem_checker.sv
rtl/eq/checkers/lth_eq_fft_checker.sv
rtl/eq/checkers/lth_eq_filter_bin_checker.sv
rtl/eq/checkers/lth_eq_filter_checker.sv
rtl/eq/checkers/lth_eq_ingress_checker.sv
rtl/eq/checkers/lth_eq_adapt_checker.sv
rtl/eq/checkers/lth_eq_regs_checker.sv
rtl/eq/checkers/lth_eq_pol_tracker_checker.sv
rtl/eq/checkers/lth_eq_monitor_checker.sv
rtl/eq/checkers/lth_eq_tracker_loop_checker.sv
rtl/eq/checkers/lth_eq_checker.sv
