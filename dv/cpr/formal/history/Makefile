# Beat hold, delay line and ingress history proofs
PROOF := history
TASKS := hold line1 line2 line5 ingress
include ../proof.mk
