rtl/common/checkers/lth_delay_mem_checker.sv
rtl/eq/checkers/lth_eq_pol_tracker_checker.sv
rtl/eq/checkers/lth_eq_tracker_loop_checker.sv
