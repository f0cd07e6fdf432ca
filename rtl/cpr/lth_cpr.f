rtl/cpr/lth_pkg.sv
rtl/cpr/lth_beat_hold.sv
rtl/common/lth_delay_mem.sv
rtl/cpr/lth_norm.sv
rtl/cpr/lth_trig_rom.sv
rtl/cpr/lth_cordic_stages.sv
rtl/cpr/lth_cordic_vector.sv
rtl/cpr/lth_cordic_rotate.sv
rtl/cpr/lth_cordic_paired.sv
rtl/cpr/lth_window_sum.sv
rtl/cpr/lth_slicer.sv
rtl/cpr/lth_slicer_thresholds.sv
rtl/cpr/lth_ingress.sv
rtl/cpr/lth_freq_tracker.sv
rtl/cpr/lth_stage1_term.sv
rtl/cpr/lth_stage1.sv
rtl/cpr/lth_unwrap_prefix.sv
rtl/cpr/lth_unwrap.sv
rtl/cpr/lth_stage2_cfg.sv
rtl/cpr/lth_stage2.sv
rtl/cpr/lth_slip_scan.sv
rtl/cpr/lth_slip.sv
rtl/cpr/lth_regs_stats.sv
rtl/cpr/lth_regs.sv
rtl/cpr/lth_cpr.sv
