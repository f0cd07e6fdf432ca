# Formal proof of the parallel unwrapper
PROOF := unwrap
include ../proof.mk
