rtl/common/checkers/lth_delay_mem_checker.sv
rtl/eq/checkers/lth_eq_regs_checker.sv
