# Window sum proof
PROOF := window_sum
include ../proof.mk
