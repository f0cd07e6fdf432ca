# Unbounded proofs of the beat hold, the delay line (abc pdr) and the ingress history (k-induction, depth 4)
[tasks]
hold
line1
line2
line5
ingress

[options]
mode prove
ingress: depth 4

[engines]
~ingress: abc pdr
ingress: smtbmc yices

[script]
hold: read_slang --top beat_hold_formal -G WIDTH=3 lth_beat_hold.sv beat_hold_formal.sv
line1: read_slang --top delay_mem_formal -G WIDTH=3 -G DEPTH=1 lth_delay_mem.sv delay_mem_formal.sv
line2: read_slang --top delay_mem_formal -G WIDTH=3 -G DEPTH=2 lth_delay_mem.sv delay_mem_formal.sv
line5: read_slang --top delay_mem_formal -G WIDTH=3 -G DEPTH=5 lth_delay_mem.sv delay_mem_formal.sv
ingress: read_slang --top ingress_formal -G LANES=4 lth_pkg.sv lth_beat_hold.sv lth_delay_mem.sv lth_ingress.sv ingress_formal.sv
hold: prep -top beat_hold_formal
line1: prep -top delay_mem_formal
line2: prep -top delay_mem_formal
line5: prep -top delay_mem_formal
ingress: prep -top ingress_formal

[files]
../../../../rtl/cpr/lth_pkg.sv
../../../../rtl/cpr/lth_beat_hold.sv
../../../../rtl/common/lth_delay_mem.sv
../../../../rtl/cpr/lth_ingress.sv
beat_hold_formal.sv
delay_mem_formal.sv
ingress_formal.sv
