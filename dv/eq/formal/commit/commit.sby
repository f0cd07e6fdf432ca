# Unbounded proof of commit atomicity at LANES = 4
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top commit_formal -G LANES=4 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_adapt_pkg.sv lth_eq_tracker_pkg.sv lth_delay_mem.sv lth_eq_sum_tree.sv lth_eq_tracker_lane.sv lth_eq_tracker_loop.sv lth_eq_monitor.sv lth_eq_pol_tracker.sv lth_eq_adapt_acc.sv lth_eq_adapt_dft.sv lth_eq_adapt.sv lth_eq_regs_stats.sv lth_eq_regs.sv commit_formal.sv
prep -top commit_formal
memory_map
opt_clean

[files]
../../../../rtl/eq/lth_eq_pkg.sv
../../../../rtl/eq/lth_eq_twiddle_pkg.sv
../../../../rtl/eq/lth_eq_adapt_pkg.sv
../../../../rtl/eq/lth_eq_tracker_pkg.sv
../../../../rtl/common/lth_delay_mem.sv
../../../../rtl/eq/lth_eq_sum_tree.sv
../../../../rtl/eq/lth_eq_tracker_lane.sv
../../../../rtl/eq/lth_eq_tracker_loop.sv
../../../../rtl/eq/lth_eq_monitor.sv
../../../../rtl/eq/lth_eq_pol_tracker.sv
../../../../rtl/eq/lth_eq_adapt_acc.sv
../../../../rtl/eq/lth_eq_adapt_dft.sv
../../../../rtl/eq/lth_eq_adapt.sv
../../../../rtl/eq/lth_eq_regs_stats.sv
../../../../rtl/eq/lth_eq_regs.sv
commit_formal.sv
