# Unbounded proof of the bank handshake of the tap engine and the filter at LANES = 4
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top bank_swap_formal -G LANES=4 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_adapt_pkg.sv lth_eq_adapt_acc.sv lth_eq_adapt_dft.sv lth_eq_adapt.sv lth_eq_filter_bin.sv lth_eq_filter.sv bank_swap_formal.sv
prep -top bank_swap_formal
# The tap values are cut: the proof is about which bank a beat reads
cutpoint w:u_adapt.u_dft.out_taps
opt_clean

[files]
../../../../rtl/eq/lth_eq_pkg.sv
../../../../rtl/eq/lth_eq_twiddle_pkg.sv
../../../../rtl/eq/lth_eq_adapt_pkg.sv
../../../../rtl/eq/lth_eq_adapt_acc.sv
../../../../rtl/eq/lth_eq_adapt_dft.sv
../../../../rtl/eq/lth_eq_adapt.sv
../../../../rtl/eq/lth_eq_filter_bin.sv
../../../../rtl/eq/lth_eq_filter.sv
bank_swap_formal.sv
