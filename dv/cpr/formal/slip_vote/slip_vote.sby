# Unbounded proof (k-induction, depth 6) of lth_slip_scan at LANES = 4 against the serial vote
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top slip_vote_formal -G LANES=4 lth_pkg.sv lth_slip_scan.sv lth_slip_vote_serial.sv slip_vote_formal.sv
prep -top slip_vote_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_slip_scan.sv
../../../../rtl/cpr/checkers/lth_slip_vote_serial.sv
slip_vote_formal.sv
