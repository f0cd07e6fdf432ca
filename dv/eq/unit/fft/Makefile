# Unit test of lth_eq_fft in both directions
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_fft
JOBS ?= 2
SEED ?= 5
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

# POINTS INVERSE MASK CYCLES, where MASK -1 takes the equalizer's scaling
SETS ?= 8:0:-1:3000 16:0:-1:3000 32:0:-1:2500 64:0:-1:2000 \
	8:1:-1:3000 16:1:-1:3000 32:1:-1:2500 64:1:-1:2000 \
	32:0:21:2500 16:1:5:3000 512:0:-1:400 256:1:-1:400

SOURCES := $(ROOT)/rtl/eq/lint/waivers.vlt \
	$(addprefix $(ROOT)/rtl/eq/,lth_eq_pkg.sv lth_eq_twiddle_pkg.sv lth_eq_fft_butterfly.sv \
	lth_eq_fft_column.sv lth_eq_fft.sv checkers/lth_eq_fft_checker.sv) \
	$(ROOT)/dv/eq/unit/fft/tb_fft.sv

# The generated C++ compiles without optimization. At 512 points that takes a
# quarter of the CPU time of Verilator's default -Os, and the runs, a few
# seconds each, stay far shorter than the builds.
OPT ?= -O0
VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --top-module tb_fft -j 1 \
	-MAKEFLAGS "OPT_FAST=$(OPT) OPT_SLOW=$(OPT) OPT_GLOBAL=$(OPT)" $(COVERAGE_FLAGS)

.PHONY: test sets lint clean

# Every set has its own binary, so the builds run JOBS at a time, each on one
# core, the largest first because they set the suite's length. The summary
# reads each set's result file in the order of SETS.
SET_TARGETS := $(subst :,_,$(addprefix set_,$(filter 512:% 256:%,$(SETS)) $(filter-out 512:% 256:%,$(SETS))))
.PHONY: $(SET_TARGETS)

test:
	@mkdir -p $(BUILD_DIR); \
	rm -f $(BUILD_DIR)/*.result; \
	$(MAKE) --no-print-directory -j$(JOBS) sets; \
	passed=0; failed=0; \
	for set in $(SETS); do \
	  IFS=: read -r points inverse mask cycles <<<"$$set"; \
	  name=fft_P$${points}_I$${inverse}_M$${mask}; \
	  dir=$(BUILD_DIR)/$$name; \
	  result=$$(cat $$dir.result 2>/dev/null); \
	  case "$$result" in \
	    build) tail -n 20 $$dir.build.log; echo "FAIL: $$name build"; failed=$$((failed + 1)); continue ;; \
	    "") echo "FAIL: $$name no result"; failed=$$((failed + 1)); continue ;; \
	  esac; \
	  tail -n 20 $$dir.run.log; \
	  if [ "$$result" = 0 ] && grep -q "^PASS: " $$dir.run.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    grep -q "^FAIL: " $$dir.run.log || echo "FAIL: $$name exit $$result"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "eq_fft: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

sets: $(SET_TARGETS)

# The result file holds the run's exit status, or "build"
$(SET_TARGETS): set_%:
	@IFS=_ read -r points inverse mask cycles <<<"$*"; \
	name=fft_P$${points}_I$${inverse}_M$${mask}; \
	dir=$(BUILD_DIR)/$$name; \
	if ! nice -n 10 verilator $(VERILATOR_FLAGS) --Mdir $$dir -o sim \
	    -GPOINTS=$$points -GINVERSE=$$inverse -GMASK=$$mask -GCYCLES=$$cycles \
	    $(SOURCES) >$$dir.build.log 2>&1; then \
	  echo build >$$dir.result; exit 0; \
	fi; \
	$$dir/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_fft_$$name.dat) >$$dir.run.log 2>&1; \
	echo $$? >$$dir.result

# POINTS INVERSE SCALED of every build's two transforms
LINT_SETS := 16:0:0 32:0:0 64:0:0 128:0:64 256:0:192 512:0:448 \
	8:1:7 16:1:15 32:1:31 64:1:63 128:1:63 256:1:63
LINT_RTL := $(filter-out %/tb_fft.sv,$(SOURCES))

lint:
	@mkdir -p $(BUILD_DIR); \
	passed=0; failed=0; \
	for set in $(LINT_SETS); do \
	  IFS=: read -r points inverse scaled <<<"$$set"; \
	  name=lint_P$${points}_I$${inverse}; \
	  if nice -n 10 verilator --lint-only -Wall --top-module lth_eq_fft -GPOINTS=$$points \
	      -GINVERSE=$$inverse -GSCALED=$$scaled $(LINT_RTL) >$(BUILD_DIR)/$$name.log 2>&1 && \
	    nice -n 10 slang --quiet -Wextra -Wno-useless-cast --top lth_eq_fft -G POINTS=$$points \
	      -G INVERSE=$$inverse -G SCALED=$$scaled $(filter-out %.vlt,$(LINT_RTL)) \
	      >>$(BUILD_DIR)/$$name.log 2>&1 && ! grep -q "warning:" $(BUILD_DIR)/$$name.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    cat $(BUILD_DIR)/$$name.log; echo "FAIL: $$name"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	if nice -n 10 verilator --lint-only -Wall --timing --top-module tb_fft $(SOURCES) \
	    >$(BUILD_DIR)/lint_tb.log 2>&1; then \
	  passed=$$((passed + 1)); \
	else \
	  cat $(BUILD_DIR)/lint_tb.log; echo "FAIL: lint_tb"; failed=$$((failed + 1)); \
	fi; \
	echo "eq_fft lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
