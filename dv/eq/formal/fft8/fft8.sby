# Unbounded proof of the 8-point inverse transform of LANES = 4, the first two
# columns and the last one in tasks of their own
[tasks]
columns
last

[options]
mode prove
depth 2

[engines]
smtbmc z3

[script]
columns: read_slang --top fft8_formal -G LANES=4 -G LAST_COLUMN=0 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv lth_eq_fft.sv fft8_formal.sv
last: read_slang --top fft8_formal -G LANES=4 -G LAST_COLUMN=1 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv lth_eq_fft.sv fft8_formal.sv
prep -top fft8_formal

[files]
../../../../rtl/eq/lth_eq_pkg.sv
../../../../rtl/eq/lth_eq_twiddle_pkg.sv
../../../../rtl/eq/lth_eq_fft_butterfly.sv
../../../../rtl/eq/lth_eq_fft_column.sv
../../../../rtl/eq/lth_eq_fft.sv
fft8_formal.sv
