rtl/checkers/lth_ingress_checker.sv
rtl/checkers/lth_unwrap_checker.sv
