# Inverse transform of LANES = 4 at eight points. The first two columns are
# proved whole. The last column is proved with its twiddle products cut, and
# the products against the reference products in three tasks of their own.
[tasks]
columns transform
last transform
product_sum product
product_single product
product_whole product

[options]
transform: mode prove
transform: depth 2
# The product tasks hold no state, so one step covers every input
product: mode bmc
product: depth 1

[engines]
smtbmc z3

[script]
columns: read_slang --top fft8_formal -G LANES=4 -G LAST_COLUMN=0 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv lth_eq_fft.sv fft8_formal.sv
last: read_slang --top fft8_formal -G LANES=4 -G LAST_COLUMN=1 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv lth_eq_fft.sv fft8_formal.sv
product_sum: read_slang --top fft8_product_formal -G PART=0 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv fft8_product_formal.sv
product_single: read_slang --top fft8_product_formal -G PART=1 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv fft8_product_formal.sv
product_whole: read_slang --top fft8_product_formal -G PART=2 lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv lth_eq_fft_column.sv fft8_product_formal.sv
transform: prep -top fft8_formal
product: prep -top fft8_product_formal
last: cutpoint w:dut.g_column[2].u_column.g_butterfly[*].u_butterfly.g_inverse.product
last: opt_clean
product_whole: cutpoint w:g_copy[*].dut.g_butterfly[*].u_butterfly.g_inverse.product
product_whole: opt_clean

[files]
../../../../rtl/eq/lth_eq_pkg.sv
../../../../rtl/eq/lth_eq_twiddle_pkg.sv
../../../../rtl/eq/lth_eq_fft_butterfly.sv
../../../../rtl/eq/lth_eq_fft_column.sv
../../../../rtl/eq/lth_eq_fft.sv
fft8_formal.sv
fft8_product_formal.sv
