# Unit test of the ingress against its model
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_ingress
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# LANES CYCLES
SETS ?= 4:3000 8:3000 16:3000
SEEDS ?= 1 2 3

SOURCES := $(addprefix $(ROOT)/rtl/,eq/lth_eq_pkg.sv common/lth_delay_mem.sv eq/lth_eq_ingress.sv \
	common/checkers/lth_delay_mem_checker.sv eq/checkers/lth_eq_ingress_checker.sv) \
	$(CURDIR)/tb_ingress.sv

VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_ingress -j $(JOBS) $(ROOT)/rtl/eq/lint/waivers.vlt \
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
	    for seed in $(SEEDS); do echo "FAIL: ingress_L$${lanes}_seed$$seed (build failed)"; failed=$$((failed + 1)); done; \
	    continue; \
	  fi; \
	  for seed in $(SEEDS); do \
	    name=ingress_L$${lanes}_seed$$seed; \
	    log=$$dir/$$name.log; \
	    $$dir/sim +seed=$$seed +name=$$name +verilator+rand+reset+2 +verilator+seed+$$seed \
	      $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_ingress_$$name.dat) >$$log 2>&1; \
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
	echo "ingress: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The unit at every lint width and the bench at its test widths, in Verilator and slang
LINT_LANES := 4 8 16 128
UNIT_SOURCES := $(addprefix $(ROOT)/rtl/,eq/lth_eq_pkg.sv common/lth_delay_mem.sv eq/lth_eq_ingress.sv common/checkers/lth_delay_mem_checker.sv eq/checkers/lth_eq_ingress_checker.sv)

lint:
	@failed=0; \
	for lanes in $(LINT_LANES); do \
	  verilator --lint-only -Wall $(ROOT)/rtl/eq/lint/waivers.vlt --top-module lth_eq_ingress -GLANES=$$lanes \
	    $(UNIT_SOURCES) || failed=$$((failed + 1)); \
	  slang --quiet -Wextra --top lth_eq_ingress -GLANES=$$lanes $(UNIT_SOURCES) 2>&1 | tee /dev/stderr | \
	    grep -q "warning:\|error:" && failed=$$((failed + 1)); \
	done; \
	for set in $(SETS); do \
	  lanes=$${set%%:*}; \
	  verilator --lint-only -Wall --timing $(ROOT)/rtl/eq/lint/waivers.vlt --top-module tb_ingress \
	    -GLANES=$$lanes $(SOURCES) || failed=$$((failed + 1)); \
	  slang --quiet -Wextra --top tb_ingress -GLANES=$$lanes $(SOURCES) 2>&1 | tee /dev/stderr | \
	    grep -q "warning:\|error:" && failed=$$((failed + 1)); \
	done; \
	echo "ingress lint: $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
