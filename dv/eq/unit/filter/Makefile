# Unit test of lth_eq_filter with its banks and swap
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_filter
JOBS ?= 2
SEED ?= 9
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# LANES CYCLES
SETS ?= 4:8000 8:6000

SOURCES := $(ROOT)/rtl/eq/lint/waivers.vlt \
	$(addprefix $(ROOT)/rtl/eq/,lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_filter_bin.sv \
	lth_eq_filter.sv checkers/lth_eq_filter_bin_checker.sv checkers/lth_eq_filter_checker.sv) \
	$(ROOT)/dv/eq/unit/filter/tb_filter.sv

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_filter -j $(JOBS) $(COVERAGE_FLAGS)

.PHONY: test lint clean

test:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for set in $(SETS); do \
	  IFS=: read -r lanes cycles <<<"$$set"; \
	  name=filter_L$${lanes}; \
	  dir=$(BUILD_DIR)/$$name; \
	  if ! nice -n 10 verilator $(VERILATOR_FLAGS) --Mdir $$dir -o sim \
	      -GLANES=$$lanes -GCYCLES=$$cycles \
	      $(SOURCES) >$$dir.build.log 2>&1; then \
	    tail -n 20 $$dir.build.log; \
	    echo "FAIL: $$name build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $$dir/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_filter_$$name.dat) >$$dir.run.log 2>&1; \
	  status=$$?; \
	  tail -n 20 $$dir.run.log; \
	  if [ $$status -eq 0 ] && grep -q "^PASS: " $$dir.run.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    grep -q "^FAIL: " $$dir.run.log || echo "FAIL: $$name exit $$status"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "eq_filter: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

LINT_LANES := 4 8 16 32 64 128
LINT_RTL := $(filter-out %/tb_filter.sv,$(SOURCES))

lint:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for lanes in $(LINT_LANES); do \
	  name=lint_L$${lanes}; \
	  if nice -n 10 verilator --lint-only -Wall --top-module lth_eq_filter -GLANES=$$lanes \
	      $(LINT_RTL) >$(BUILD_DIR)/$$name.log 2>&1 && \
	    nice -n 10 slang --quiet -Wextra -Wno-useless-cast --top lth_eq_filter -G LANES=$$lanes \
	      $(filter-out %.vlt,$(LINT_RTL)) >>$(BUILD_DIR)/$$name.log 2>&1 && \
	    ! grep -q "warning:" $(BUILD_DIR)/$$name.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    cat $(BUILD_DIR)/$$name.log; echo "FAIL: $$name"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	if nice -n 10 verilator --lint-only -Wall --timing --top-module tb_filter $(SOURCES) \
	    >$(BUILD_DIR)/lint_tb.log 2>&1; then \
	  passed=$$((passed + 1)); \
	else \
	  cat $(BUILD_DIR)/lint_tb.log; echo "FAIL: lint_tb"; failed=$$((failed + 1)); \
	fi; \
	echo "eq_filter lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
