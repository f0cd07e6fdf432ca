# Configuration copy proofs of stage 1, stage 2 and the tracker
PROOF := copies
TASKS := stage1 stage2 stage2_l4 link tracker
include ../proof.mk
