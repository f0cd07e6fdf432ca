# Unbounded proof that the two valid copies read by mutant m22 and by the
# original line are equal in every reachable state (stage 2 without ML, LANES = 4)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top m22_formal -G LANES=4 lth_pkg.sv lth_beat_hold.sv lth_delay_mem.sv lth_norm.sv lth_cordic_stages.sv lth_cordic_rotate.sv lth_cordic_paired.sv lth_window_sum.sv lth_slicer.sv lth_slicer_thresholds.sv lth_stage2_cfg.sv lth_stage2.sv m22_formal.sv
prep -top m22_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_beat_hold.sv
../../../../rtl/common/lth_delay_mem.sv
../../../../rtl/cpr/lth_norm.sv
../../../../rtl/cpr/lth_cordic_stages.sv
../../../../rtl/cpr/lth_cordic_rotate.sv
../../../../rtl/cpr/lth_cordic_paired.sv
../../../../rtl/cpr/lth_window_sum.sv
../../../../rtl/cpr/lth_slicer.sv
../../../../rtl/cpr/lth_slicer_thresholds.sv
../../../../rtl/cpr/lth_stage2_cfg.sv
../../../../rtl/cpr/lth_stage2.sv
m22_formal.sv
