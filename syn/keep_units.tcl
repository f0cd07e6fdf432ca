# Keep the units of lth_cpr as their own modules so that cells and slack can be
# reported per unit; everything below a unit is flattened into it.
foreach unit {lth_regs lth_ingress lth_freq_tracker lth_stage1 lth_unwrap lth_stage2 lth_slip} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
