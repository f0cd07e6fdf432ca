# Commit atomicity proof of the equalizer
PROOF := eq_commit
SBY_FILE := commit.sby
include ../../../cpr/formal/proof.mk
