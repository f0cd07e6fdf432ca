# Unit test of the tap engine against its model
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_adapt
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# LANES CYCLES
SETS ?= 4:8000 8:8000 16:8000
SEEDS ?= 1 2 3
# 0 leaves out the accumulator clamp bench
ACC ?= 1

SOURCES := $(addprefix $(ROOT)/rtl/,eq/lth_eq_pkg.sv eq/lth_eq_twiddle_pkg.sv eq/lth_eq_adapt_pkg.sv \
	eq/lth_eq_adapt_acc.sv eq/lth_eq_adapt_dft.sv eq/lth_eq_adapt.sv eq/checkers/lth_eq_adapt_checker.sv) \
	$(CURDIR)/tb_adapt.sv

# Accumulator clamp, out of reach of any legal period of the engine
ACC_SOURCES := $(addprefix $(ROOT)/rtl/,eq/lth_eq_pkg.sv eq/lth_eq_adapt_pkg.sv eq/lth_eq_adapt_acc.sv) \
	$(CURDIR)/tb_adapt_acc.sv

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_adapt -j $(JOBS) $(ROOT)/rtl/eq/lint/waivers.vlt \
	$(COVERAGE_FLAGS)

.PHONY: test lint clean

test:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for set in $(SETS); do \
	  IFS=: read -r lanes cycles <<<"$$set"; \
	  dir=$(BUILD_DIR)/lanes$$lanes; \
	  if ! nice -n 10 verilator $(VERILATOR_FLAGS) --Mdir $$dir -o sim \
	      -GLANES=$$lanes -GCYCLES=$$cycles $(SOURCES) >$$dir.build.log 2>&1; then \
	    tail -n 20 $$dir.build.log; \
	    for seed in $(SEEDS); do echo "FAIL: adapt_L$${lanes}_seed$$seed (build failed)"; failed=$$((failed + 1)); done; \
	    continue; \
	  fi; \
	  for seed in $(SEEDS); do \
	    name=adapt_L$${lanes}_seed$$seed; \
	    log=$$dir/$$name.log; \
	    $$dir/sim +seed=$$seed +name=$$name +verilator+rand+reset+2 +verilator+seed+$$seed \
	      $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_adapt_$$name.dat) >$$log 2>&1; \
	    status=$$?; \
	    grep -E "^$$name:" $$log; \
	    if [ $$status -eq 0 ] && grep -qx "PASS: $$name" $$log; then \
	      echo "PASS: $$name"; passed=$$((passed + 1)); \
	    else \
	      grep -E "ERROR|Assertion|%Error" $$log | head -n 8; \
	      echo "FAIL: $$name (exit $$status)"; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	name=adapt_acc_L4; dir=$(BUILD_DIR)/acc; \
	if [ "$(ACC)" = 0 ]; then \
	  :; \
	elif nice -n 10 verilator $(subst tb_adapt,tb_adapt_acc,$(VERILATOR_FLAGS)) --Mdir $$dir -o sim -GLANES=4 \
	    $(ACC_SOURCES) >$$dir.build.log 2>&1 \
	    && $$dir/sim +name=$$name +verilator+rand+reset+2 $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_adapt_$$name.dat) >$$dir/$$name.log 2>&1 \
	    && grep -qx "PASS: $$name" $$dir/$$name.log; then \
	  grep -E "^$$name:" $$dir/$$name.log; echo "PASS: $$name"; passed=$$((passed + 1)); \
	else \
	  tail -n 20 $$dir.build.log; grep -E "ERROR|Assertion|%Error" $$dir/$$name.log | head -n 8; \
	  echo "FAIL: $$name"; failed=$$((failed + 1)); \
	fi; \
	echo "adapt: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The unit at every lint width and the bench at its test widths, in Verilator and slang
LINT_LANES := 4 8 16 128
UNIT_SOURCES := $(addprefix $(ROOT)/rtl/,eq/lth_eq_pkg.sv eq/lth_eq_twiddle_pkg.sv eq/lth_eq_adapt_pkg.sv eq/lth_eq_adapt_acc.sv eq/lth_eq_adapt_dft.sv eq/lth_eq_adapt.sv eq/checkers/lth_eq_adapt_checker.sv)

lint:
	@failed=0; \
	for lanes in $(LINT_LANES); do \
	  verilator --lint-only -Wall $(ROOT)/rtl/eq/lint/waivers.vlt --top-module lth_eq_adapt -GLANES=$$lanes \
	    $(UNIT_SOURCES) || failed=$$((failed + 1)); \
	  slang --quiet -Wextra --top lth_eq_adapt -GLANES=$$lanes $(UNIT_SOURCES) 2>&1 | tee /dev/stderr | \
	    grep -q "warning:\|error:" && failed=$$((failed + 1)); \
	done; \
	for set in $(SETS); do \
	  lanes=$${set%%:*}; \
	  verilator --lint-only -Wall --timing $(ROOT)/rtl/eq/lint/waivers.vlt --top-module tb_adapt \
	    -GLANES=$$lanes $(SOURCES) || failed=$$((failed + 1)); \
	  slang --quiet -Wextra --top tb_adapt -GLANES=$$lanes $(SOURCES) 2>&1 | tee /dev/stderr | \
	    grep -q "warning:\|error:" && failed=$$((failed + 1)); \
	done; \
	verilator --lint-only -Wall --timing $(ROOT)/rtl/eq/lint/waivers.vlt --top-module tb_adapt_acc \
	  -GLANES=4 $(ACC_SOURCES) || failed=$$((failed + 1)); \
	slang --quiet -Wextra --top tb_adapt_acc -GLANES=4 $(ACC_SOURCES) 2>&1 | tee /dev/stderr | \
	  grep -q "warning:\|error:" && failed=$$((failed + 1)); \
	echo "adapt lint: $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
