# Unit tests of the frequency tracker
SHELL := /bin/bash
ROOT := $(abspath ../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_tracker
JOBS ?= 2
SEED ?= 1
BEATS ?= 4000
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

RTL := $(ROOT)/rtl/cpr/lth_pkg.sv \
	$(ROOT)/rtl/cpr/lth_freq_tracker.sv \
	$(ROOT)/rtl/cpr/checkers/lth_freq_tracker_checker.sv
TB := $(CURDIR)/lth_freq_tracker_tb.sv

CONFIGS := l8 l128 l8_no_tracker l128_no_tracker
params_l8 := -GLANES=8 -GHAS_TRACKER=1
params_l128 := -GLANES=128 -GHAS_TRACKER=1
params_l8_no_tracker := -GLANES=8 -GHAS_TRACKER=0
params_l128_no_tracker := -GLANES=128 -GHAS_TRACKER=0

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique \
	--top-module lth_freq_tracker_tb -j $(JOBS) $(COVERAGE_FLAGS)

SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +beats=$(BEATS)

.PHONY: test build clean

build: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/Vlth_freq_tracker_tb)

$(BUILD_DIR)/%/Vlth_freq_tracker_tb: $(RTL) $(TB)
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(VERILATOR_FLAGS) $(params_$*) -Mdir $(BUILD_DIR)/$* $(RTL) $(TB) \
		> $(BUILD_DIR)/$*/build.log 2>&1 || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

# A configuration that fails to build, stops early or prints no summary counts as one failure
test:
	@passed=0; failed=0; \
	for config in $(CONFIGS); do \
	  log=$(BUILD_DIR)/$$config/sim.log; \
	  mkdir -p $(BUILD_DIR)/$$config; \
	  if ! $(MAKE) --no-print-directory $(BUILD_DIR)/$$config/Vlth_freq_tracker_tb; then \
	    echo "FAIL: $${config}_build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $(BUILD_DIR)/$$config/Vlth_freq_tracker_tb $(SIM_ARGS) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/tracker_$$config.dat) > $$log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|INFO|ERROR)" $$log; \
	  p=$$(grep -c "^PASS: " $$log); f=$$(grep -c "^FAIL: " $$log); \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  if [ $$status -ne 0 ] || ! grep -q "^DONE: " $$log; then \
	    grep -E "Assertion|%Error" $$log | head -n 5; \
	    echo "FAIL: $${config}_run (exit $$status)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "tracker: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
