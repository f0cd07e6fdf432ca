# Unit test of the slip corrector and output stage
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/slip
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# Variant: lanes and HAS_CROSS; runs: variant and seed
VARIANTS := lanes8_cross1 lanes16_cross1 lanes4_cross1 lanes8_cross0 lanes128_cross1
RUNS := lanes8_cross1:1 lanes8_cross1:2 lanes8_cross1:3 lanes16_cross1:1 lanes16_cross1:2 \
	lanes4_cross1:1 lanes8_cross0:1 lanes128_cross1:5

SOURCES := $(ROOT)/rtl/cpr/lth_pkg.sv \
	$(ROOT)/rtl/cpr/lth_slicer.sv \
	$(ROOT)/rtl/cpr/lth_slicer_thresholds.sv \
	$(ROOT)/rtl/cpr/lth_slip_scan.sv \
	$(ROOT)/rtl/cpr/lth_slip.sv \
	$(ROOT)/rtl/cpr/checkers/lth_slip_vote_serial.sv \
	$(ROOT)/rtl/cpr/checkers/lth_slip_scan_checker.sv \
	$(ROOT)/rtl/cpr/checkers/lth_slip_checker.sv \
	$(CURDIR)/tb_slip.sv

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j 2 --top-module tb_slip $(COVERAGE_FLAGS)

lanes = $(patsubst lanes%,%,$(word 1,$(subst _, ,$(1))))
cross = $(patsubst cross%,%,$(word 2,$(subst _, ,$(1))))

.PHONY: test clean

$(BUILD_DIR)/%/Vtb_slip: $(SOURCES)
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(VERILATOR_FLAGS) -GLANES=$(call lanes,$*) -GHAS_CROSS=$(call cross,$*) \
		--Mdir $(BUILD_DIR)/$* $(SOURCES) >$(BUILD_DIR)/$*/build.log 2>&1 \
		|| { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

test:
	@mkdir -p $(BUILD_DIR)
	@passed=0; failed=0; \
	for variant in $(VARIANTS); do \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/$$variant/Vtb_slip || true; \
	done; \
	for run in $(RUNS); do \
	  variant=$${run%%:*}; seed=$${run##*:}; \
	  name=$${variant}_seed$$seed; \
	  log=$(BUILD_DIR)/$$variant/$$name.log; \
	  if [ ! -x $(BUILD_DIR)/$$variant/Vtb_slip ]; then \
	    echo "FAIL: $$name (build failed)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $(BUILD_DIR)/$$variant/Vtb_slip +seed=$$seed +name=$$name \
	    +verilator+rand+reset+2 +verilator+seed+$$seed $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/slip_$$name.dat) >$$log 2>&1; \
	  status=$$?; \
	  grep -E "^$$name:" $$log; \
	  if [ $$status -eq 0 ] && grep -qx "PASS: $$name" $$log; then \
	    echo "PASS: $$name"; passed=$$((passed + 1)); \
	  else \
	    grep -E "ERROR|Assertion|%Error" $$log | head -n 5; \
	    echo "FAIL: $$name (exit $$status)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "slip: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
