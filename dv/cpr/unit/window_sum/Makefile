# Unit test of lth_window_sum over both stages' widths
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_window_sum
JOBS ?= 2
SEED ?= 7
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# LANES TERM_W SUM_W CYCLES
SETS := 4:18:26:20000 8:18:26:20000 128:18:26:3000 \
	4:21:27:20000 8:21:27:20000 128:21:27:3000

SOURCES := $(ROOT)/rtl/cpr/lth_window_sum.sv \
	$(ROOT)/rtl/cpr/checkers/lth_window_sum_checker.sv \
	$(ROOT)/dv/cpr/unit/window_sum/tb_window_sum.sv

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_window_sum -j $(JOBS) $(COVERAGE_FLAGS)

.PHONY: test clean

test:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for set in $(SETS); do \
	  IFS=: read -r lanes term sum cycles <<<"$$set"; \
	  name=L$${lanes}_T$${term}_S$${sum}; \
	  dir=$(BUILD_DIR)/$$name; \
	  if ! verilator $(VERILATOR_FLAGS) --Mdir $$dir -o sim \
	      -GLANES=$$lanes -GTERM_W=$$term -GSUM_W=$$sum -GCYCLES=$$cycles \
	      $(SOURCES) >$$dir.build.log 2>&1; then \
	    tail -n 20 $$dir.build.log; \
	    echo "FAIL: $$name build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $$dir/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/window_sum_$$name.dat) >$$dir.run.log 2>&1; \
	  status=$$?; \
	  cat $$dir.run.log; \
	  if [ $$status -eq 0 ] && grep -q "^PASS: $$name " $$dir.run.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    grep -q "^FAIL: $$name" $$dir.run.log || echo "FAIL: $$name exit $$status"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "window_sum: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
