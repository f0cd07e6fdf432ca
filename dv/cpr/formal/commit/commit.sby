# Unbounded proof of the configuration commit of lth_regs at LANES = 4
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top commit_formal -G LANES=4 lth_pkg.sv lth_regs_stats.sv lth_regs.sv commit_formal.sv
prep -top commit_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_regs_stats.sv
../../../../rtl/cpr/lth_regs.sv
commit_formal.sv
