rtl/cpr/checkers/lth_beat_hold_checker.sv
rtl/common/checkers/lth_delay_mem_checker.sv
rtl/cpr/checkers/lth_ingress_checker.sv
rtl/cpr/checkers/lth_unwrap_checker.sv
rtl/cpr/checkers/lth_window_sum_checker.sv
rtl/cpr/checkers/lth_stage1_checker.sv
rtl/cpr/checkers/lth_slip_vote_serial.sv
rtl/cpr/checkers/lth_slip_scan_checker.sv
rtl/cpr/checkers/lth_slip_checker.sv
rtl/cpr/checkers/lth_regs_checker.sv
rtl/cpr/checkers/lth_stage2_checker.sv
rtl/cpr/checkers/lth_freq_tracker_checker.sv
rtl/cpr/checkers/lth_stage2_cfg_checker.sv
