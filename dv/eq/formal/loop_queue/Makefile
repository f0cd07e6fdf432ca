# Step queue proof of the tracker loop
PROOF := eq_loop_queue
SBY_FILE := loop_queue.sby
include ../../../cpr/formal/proof.mk
