# Unit tests of the polarization tracker
SHELL := /bin/bash
ROOT := $(abspath ../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_tracker
JOBS ?= 2
SEED ?= 1
BEATS ?= 3000
LONG_BEATS ?= 200000
LONG_MU_J ?= 14
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

RTL := $(ROOT)/rtl/eq/lth_eq_pkg.sv \
	$(ROOT)/rtl/eq/lth_eq_tracker_pkg.sv \
	$(ROOT)/rtl/common/lth_delay_mem.sv \
	$(ROOT)/rtl/eq/lth_eq_sum_tree.sv \
	$(ROOT)/rtl/eq/lth_eq_tracker_lane.sv \
	$(ROOT)/rtl/eq/lth_eq_tracker_loop.sv \
	$(ROOT)/rtl/eq/lth_eq_monitor.sv \
	$(ROOT)/rtl/eq/lth_eq_pol_tracker.sv
CHECKERS := $(ROOT)/rtl/common/checkers/lth_delay_mem_checker.sv \
	$(ROOT)/rtl/eq/checkers/lth_eq_pol_tracker_checker.sv \
	$(ROOT)/rtl/eq/checkers/lth_eq_tracker_loop_checker.sv \
	$(ROOT)/rtl/eq/checkers/lth_eq_monitor_checker.sv
TB := $(CURDIR)/lth_eq_pol_tracker_tb.sv
MODEL := $(CURDIR)/tracker_model.cpp
WAIVERS := $(ROOT)/rtl/eq/lint/waivers.vlt

CONFIGS ?= l4 l8 l16
LINT_LANES := 4 8 16 128

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique \
	--top-module lth_eq_pol_tracker_tb -j $(JOBS) -CFLAGS -O1 $(COVERAGE_FLAGS)

NORM_BEATS ?= 200000

SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +beats=$(BEATS) \
	+norm_beats=$(NORM_BEATS)

.PHONY: test build long lint clean

build: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/Vlth_eq_pol_tracker_tb)

$(BUILD_DIR)/l%/Vlth_eq_pol_tracker_tb: $(RTL) $(CHECKERS) $(TB) $(MODEL) $(WAIVERS)
	@mkdir -p $(BUILD_DIR)/l$*
	verilator $(VERILATOR_FLAGS) -GLANES=$* -Mdir $(BUILD_DIR)/l$* $(WAIVERS) $(RTL) $(CHECKERS) \
		$(TB) $(MODEL) > $(BUILD_DIR)/l$*/build.log 2>&1 || { tail -n 30 $(BUILD_DIR)/l$*/build.log; exit 1; }

# A configuration that fails to build, stops early or prints no summary counts as one failure
test:
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
	  log=$(BUILD_DIR)/$$config/sim.log; \
	  mkdir -p $(BUILD_DIR)/$$config; \
	  if ! $(MAKE) --no-print-directory $(BUILD_DIR)/$$config/Vlth_eq_pol_tracker_tb; then \
	    echo "FAIL: $${config}_build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $(BUILD_DIR)/$$config/Vlth_eq_pol_tracker_tb $(SIM_ARGS) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_tracker_$$config.dat) > $$log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|INFO|ERROR)" $$log | sed "s/^\([A-Z]*\): /\1: $$config /"; \
	  p=$$(grep -c "^PASS: " $$log); f=$$(grep -c "^FAIL: " $$log); \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  if [ $$status -ne 0 ] || ! grep -q "^DONE: " $$log; then \
	    grep -E "Assertion|%Error" $$log | head -n 5; \
	    echo "FAIL: $${config}_run (exit $$status)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "tracker: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Constant-modulus run at LANES = 8; reports the largest deviation of |a|^2 + |b|^2 from 1
long: $(BUILD_DIR)/l8/Vlth_eq_pol_tracker_tb
	@log=$(BUILD_DIR)/l8/long_$(LONG_MU_J).log; \
	$(BUILD_DIR)/l8/Vlth_eq_pol_tracker_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +seed=$(SEED) +long +beats=$(LONG_BEATS) +mu_j=$(LONG_MU_J) > $$log 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL|INFO|ERROR)" $$log; \
	p=$$(grep -c "^PASS: " $$log); f=$$(grep -c "^FAIL: " $$log); \
	if [ $$status -ne 0 ] || ! grep -q "^DONE: " $$log; then \
	  grep -E "Assertion|%Error" $$log | head -n 5; f=$$((f + 1)); \
	fi; \
	echo "tracker_long: $$p passed, $$f failed"; \
	[ $$f -eq 0 ]

# Lint of the unit with its checkers at 4, 8, 16 and 128 lanes, by Verilator and slang
lint:
	@mkdir -p $(BUILD_DIR); failed=0; \
	for lanes in $(LINT_LANES); do \
	  if verilator --lint-only -Wall --top-module lth_eq_pol_tracker -GLANES=$$lanes \
	      $(WAIVERS) $(RTL) $(CHECKERS) > /dev/null 2>$(BUILD_DIR)/lint_$$lanes.log; then \
	    echo "PASS: verilator_lanes_$$lanes"; \
	  else \
	    grep -v "^ " $(BUILD_DIR)/lint_$$lanes.log | head -n 10; \
	    echo "FAIL: verilator_lanes_$$lanes"; failed=$$((failed + 1)); \
	  fi; \
	  if slang -Wextra --top lth_eq_pol_tracker -GLANES=$$lanes $(RTL) $(CHECKERS) \
	      > $(BUILD_DIR)/slang_$$lanes.log 2>&1 && ! grep -q "warning:" $(BUILD_DIR)/slang_$$lanes.log; then \
	    echo "PASS: slang_lanes_$$lanes"; \
	  else \
	    grep -E "error:|warning:" $(BUILD_DIR)/slang_$$lanes.log | head -n 10; \
	    echo "FAIL: slang_lanes_$$lanes"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "tracker_lint: $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
