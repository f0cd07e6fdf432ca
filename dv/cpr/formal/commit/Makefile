# Configuration commit proof
PROOF := commit
include ../proof.mk
