`verilator_config
// Coverage builds count the RTL without its checkers, and the cover groups
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/eq/checkers/*"
coverage_off -file "*/rtl/common/checkers/*"
