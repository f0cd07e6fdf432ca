# Unit test of lth_stage1 at small LANES
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_stage1
JOBS ?= 2
SEED ?= 11
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# LANES CYCLES
SETS := 4:4000 8:3000

SOURCES := $(addprefix $(ROOT)/rtl/cpr/,lth_pkg.sv lth_beat_hold.sv lth_norm.sv lth_trig_rom.sv \
	lth_cordic_stages.sv lth_cordic_vector.sv lth_window_sum.sv lth_stage1_term.sv lth_stage1.sv \
	checkers/lth_window_sum_checker.sv checkers/lth_stage1_checker.sv) \
	$(ROOT)/dv/cpr/unit/stage1/tb_stage1.sv

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_stage1 -j $(JOBS) $(COVERAGE_FLAGS)

.PHONY: test clean

test:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for set in $(SETS); do \
	  IFS=: read -r lanes cycles <<<"$$set"; \
	  name=stage1_L$${lanes}; \
	  dir=$(BUILD_DIR)/$$name; \
	  if ! verilator $(VERILATOR_FLAGS) --Mdir $$dir -o sim \
	      -GLANES=$$lanes -GCYCLES=$$cycles $(SOURCES) >$$dir.build.log 2>&1; then \
	    tail -n 20 $$dir.build.log; \
	    echo "FAIL: $$name build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $$dir/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/stage1_$$name.dat) >$$dir.run.log 2>&1; \
	  status=$$?; \
	  tail -n 30 $$dir.run.log; \
	  if [ $$status -eq 0 ] && grep -q "^PASS: $$name " $$dir.run.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    grep -q "^FAIL: $$name" $$dir.run.log || echo "FAIL: $$name exit $$status"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "stage1: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
