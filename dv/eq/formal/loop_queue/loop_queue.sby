# Unbounded proof of the tracker's step queue at LANES = 4
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top loop_queue_formal -G LANES=4 lth_eq_pkg.sv lth_eq_tracker_pkg.sv lth_eq_sum_tree.sv lth_eq_tracker_loop.sv loop_queue_formal.sv
prep -top loop_queue_formal

[files]
../../../../rtl/eq/lth_eq_pkg.sv
../../../../rtl/eq/lth_eq_tracker_pkg.sv
../../../../rtl/eq/lth_eq_sum_tree.sv
../../../../rtl/eq/lth_eq_tracker_loop.sv
loop_queue_formal.sv
