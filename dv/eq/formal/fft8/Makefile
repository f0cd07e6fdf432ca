# Inverse transform proof at eight points
PROOF := eq_fft8
SBY_FILE := fft8.sby
TASKS := columns last
# The last column is not decided within this limit, see doc/eq/formal.rst
PROOF_TIMEOUT ?= 600
include ../../../cpr/formal/proof.mk
