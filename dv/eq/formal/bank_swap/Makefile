# Bank handshake proof of the tap engine and the filter
PROOF := eq_bank_swap
SBY_FILE := bank_swap.sby
include ../../../cpr/formal/proof.mk
