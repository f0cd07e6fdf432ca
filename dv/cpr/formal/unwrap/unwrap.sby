# Unbounded proof of lth_unwrap at LANES = 4 against the serial unwrapper
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top unwrap_formal -G LANES=4 lth_pkg.sv lth_unwrap_prefix.sv lth_unwrap.sv unwrap_formal.sv
prep -top unwrap_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_unwrap_prefix.sv
../../../../rtl/cpr/lth_unwrap.sv
unwrap_formal.sv
