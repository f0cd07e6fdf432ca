rtl/common/checkers/lth_delay_mem_checker.sv
rtl/eq/checkers/lth_eq_fft_checker.sv
rtl/eq/checkers/lth_eq_filter_bin_checker.sv
rtl/eq/checkers/lth_eq_filter_checker.sv
