# Equivalence of the tracker lane with and without mutant m15. scripts/mutants.sh
# puts the unmutated RTL in gold/rtl and a copy with the row's fault in gate/rtl.

[gold]
read_slang --top lth_eq_tracker_lane gold/rtl/eq/lth_eq_pkg.sv gold/rtl/eq/lth_eq_tracker_pkg.sv gold/rtl/eq/lth_eq_tracker_lane.sv
prep -top lth_eq_tracker_lane

[gate]
read_slang --top lth_eq_tracker_lane gate/rtl/eq/lth_eq_pkg.sv gate/rtl/eq/lth_eq_tracker_pkg.sv gate/rtl/eq/lth_eq_tracker_lane.sv
prep -top lth_eq_tracker_lane

[strategy sat]
use sat
depth 5
