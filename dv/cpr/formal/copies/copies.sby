# Unbounded proofs of the configuration copies of stage 1, stage 2 and the tracker
[tasks]
stage1
stage2 banks
stage2_l4 banks
link
tracker

[options]
mode prove
stage1: depth 12
stage2: depth 1
stage2_l4: depth 3
tracker: depth 1

[engines]
stage1: smtbmc bitwuzla
banks: smtbmc bitwuzla
tracker: smtbmc bitwuzla
link: abc pdr

[script]
stage1: read_slang --top stage1_copy_formal -G LANES=4 lth_pkg.sv lth_beat_hold.sv lth_norm.sv lth_trig_rom.sv lth_cordic_stages.sv lth_cordic_vector.sv lth_window_sum.sv lth_stage1_term.sv lth_stage1.sv stage1_copy_formal.sv
stage1: prep -top stage1_copy_formal
stage2: read_slang --top stage2_copy_formal -G LANES=8 -G GROUPS=1 lth_pkg.sv lth_slicer_thresholds.sv lth_stage2_cfg.sv stage2_copy_formal.sv
stage2_l4: read_slang --top stage2_copy_formal -G LANES=4 -G GROUPS=1 lth_pkg.sv lth_slicer_thresholds.sv lth_stage2_cfg.sv stage2_copy_formal.sv
banks: prep -top stage2_copy_formal
tracker: read_slang --top tracker_copy_formal -G LANES=4 lth_pkg.sv lth_freq_tracker.sv tracker_copy_formal.sv
tracker: prep -top tracker_copy_formal
link: read_slang --top link_formal -G LANES=4 lth_pkg.sv lth_regs_stats.sv lth_regs.sv lth_beat_hold.sv lth_delay_mem.sv lth_ingress.sv link_formal.sv
link: prep -top link_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_beat_hold.sv
../../../../rtl/cpr/lth_norm.sv
../../../../rtl/cpr/lth_trig_rom.sv
../../../../rtl/cpr/lth_cordic_stages.sv
../../../../rtl/cpr/lth_cordic_vector.sv
../../../../rtl/cpr/lth_window_sum.sv
../../../../rtl/cpr/lth_stage1_term.sv
../../../../rtl/cpr/lth_stage1.sv
../../../../rtl/cpr/lth_slicer_thresholds.sv
../../../../rtl/cpr/lth_stage2_cfg.sv
../../../../rtl/cpr/lth_freq_tracker.sv
../../../../rtl/cpr/lth_regs_stats.sv
../../../../rtl/cpr/lth_regs.sv
../../../../rtl/common/lth_delay_mem.sv
../../../../rtl/cpr/lth_ingress.sv
stage1_copy_formal.sv
stage2_copy_formal.sv
tracker_copy_formal.sv
link_formal.sv
