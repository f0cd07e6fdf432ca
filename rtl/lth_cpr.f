rtl/lth_pkg.sv
rtl/lth_beat_hold.sv
rtl/lth_delay_mem.sv
rtl/lth_norm.sv
rtl/lth_trig_rom.sv
rtl/lth_cordic_stages.sv
rtl/lth_cordic_vector.sv
rtl/lth_cordic_rotate.sv
rtl/lth_cordic_paired.sv
rtl/lth_window_sum.sv
rtl/lth_slicer.sv
rtl/lth_slicer_thresholds.sv
rtl/lth_ingress.sv
rtl/lth_freq_tracker.sv
rtl/lth_stage1_term.sv
rtl/lth_stage1.sv
rtl/lth_unwrap_prefix.sv
rtl/lth_unwrap.sv
rtl/lth_stage2_cfg.sv
rtl/lth_stage2.sv
rtl/lth_slip_scan.sv
rtl/lth_slip.sv
rtl/lth_regs_stats.sv
rtl/lth_regs.sv
rtl/lth_cpr.sv
