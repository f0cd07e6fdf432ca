# Slip vote proof
PROOF := slip_vote
include ../proof.mk
