# Unit test of the parallel unwrapper
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_unwrap
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

LANE_COUNTS := 4 8 128
SEEDS := 1 2 3

SOURCES := $(ROOT)/rtl/cpr/lth_pkg.sv \
	$(ROOT)/rtl/cpr/lth_unwrap_prefix.sv \
	$(ROOT)/rtl/cpr/lth_unwrap.sv \
	$(ROOT)/rtl/cpr/checkers/lth_unwrap_checker.sv \
	$(CURDIR)/tb_unwrap.sv

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j 2 --top-module tb_unwrap $(COVERAGE_FLAGS)

.PHONY: test clean

$(BUILD_DIR)/lanes%/Vtb_unwrap: $(SOURCES)
	@mkdir -p $(BUILD_DIR)/lanes$*
	verilator $(VERILATOR_FLAGS) -GLANES=$* --Mdir $(BUILD_DIR)/lanes$* $(SOURCES) >$(BUILD_DIR)/lanes$*/build.log 2>&1 \
		|| { tail -n 30 $(BUILD_DIR)/lanes$*/build.log; exit 1; }

test:
	@mkdir -p $(BUILD_DIR)
	@passed=0; failed=0; \
	for lanes in $(LANE_COUNTS); do \
	  if ! $(MAKE) --no-print-directory $(BUILD_DIR)/lanes$$lanes/Vtb_unwrap; then \
	    for seed in $(SEEDS); do echo "FAIL: lanes$${lanes}_seed$$seed (build failed)"; failed=$$((failed + 1)); done; \
	    continue; \
	  fi; \
	  for seed in $(SEEDS); do \
	    name=lanes$${lanes}_seed$$seed; \
	    log=$(BUILD_DIR)/lanes$$lanes/$$name.log; \
	    $(BUILD_DIR)/lanes$$lanes/Vtb_unwrap +seed=$$seed +name=$$name \
	      +verilator+rand+reset+2 +verilator+seed+$$seed $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/unwrap_$$name.dat) >$$log 2>&1; \
	    status=$$?; \
	    grep -E "^$$name:" $$log; \
	    if [ $$status -eq 0 ] && grep -qx "PASS: $$name" $$log; then \
	      echo "PASS: $$name"; passed=$$((passed + 1)); \
	    else \
	      grep -E "ERROR|Assertion|%Error" $$log | head -n 5; \
	      echo "FAIL: $$name (exit $$status)"; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "unwrap: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
