# Performance targets for the test runner
.PHONY: test
test: perf

include ../tb/perf.mk
