`verilator_config
// Per-lane blocks verilated once per parameter set and shared by every lane
hier_block -module "lth_stage1_term"
hier_block -module "lth_cordic_vector"
hier_block -module "lth_cordic_rotate"
hier_block -module "lth_cordic_paired"
