rtl/common/checkers/lth_delay_mem_checker.sv
