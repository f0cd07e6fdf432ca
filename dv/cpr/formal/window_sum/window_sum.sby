# Unbounded proof (k-induction, depth 3) of lth_window_sum at LANES = 4, 3-bit terms and 5-bit sums
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top window_sum_formal lth_window_sum.sv window_sum_formal.sv
prep -top window_sum_formal

[files]
../../../../rtl/cpr/lth_window_sum.sv
window_sum_formal.sv
