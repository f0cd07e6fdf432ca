# Inverse transform proof at eight points
PROOF := eq_fft8
SBY_FILE := fft8.sby
TASKS := columns last product_sum product_single product_whole
PROOF_TIMEOUT ?= 600
include ../../../cpr/formal/proof.mk
