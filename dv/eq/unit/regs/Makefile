# Unit test of lth_eq_regs at three widths, with the C header compiled in
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_eq_regs
SEED ?= 1
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

RTL := $(ROOT)/rtl/eq/lth_eq_pkg.sv \
       $(ROOT)/rtl/eq/lth_eq_regs_stats.sv \
       $(ROOT)/rtl/eq/lth_eq_regs.sv \
       $(ROOT)/rtl/eq/checkers/lth_eq_regs_checker.sv
BENCH := $(ROOT)/dv/eq/unit/regs/lth_eq_regs_tb.sv
DPI := $(ROOT)/dv/eq/unit/regs/regs_header.c
HEADER := $(ROOT)/sw/lth_eq_regs.h
WAIVERS := $(ROOT)/rtl/eq/lint/waivers.vlt $(ROOT)/dv/eq/unit/regs/waivers.vlt

VARIANTS ?= lanes4 lanes16 lanes128
PARAMS_lanes4 := -GLANES=4
PARAMS_lanes16 := -GLANES=16
PARAMS_lanes128 := -GLANES=128

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wall \
	--x-initial unique --x-assign unique \
	-Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	-CFLAGS -I$(ROOT)/sw --top-module lth_eq_regs_tb $(COVERAGE_FLAGS)

.PHONY: test build lint clean

build: $(foreach v,$(VARIANTS),$(BUILD_DIR)/$(v)/Vlth_eq_regs_tb)

$(BUILD_DIR)/%/Vlth_eq_regs_tb: $(RTL) $(BENCH) $(DPI) $(HEADER) $(WAIVERS)
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(VERILATOR_FLAGS) $(PARAMS_$*) --Mdir $(BUILD_DIR)/$* -o Vlth_eq_regs_tb \
		$(WAIVERS) $(RTL) $(BENCH) $(DPI) > $(BUILD_DIR)/$*/build.log 2>&1 \
		|| { cat $(BUILD_DIR)/$*/build.log; exit 1; }
	@! grep -q "%Warning" $(BUILD_DIR)/$*/build.log || \
		{ grep -A3 "%Warning" $(BUILD_DIR)/$*/build.log; rm -f $@; exit 1; }

# The unit and the bench, with every warning on in both tools
lint:
	@mkdir -p $(BUILD_DIR)
	@for v in $(VARIANTS); do \
	  verilator --lint-only -Wall $(PARAMS_$$v) --top-module lth_eq_regs \
	    $(WAIVERS) $(RTL) || exit 1; \
	  verilator --lint-only --timing -Wall $(PARAMS_$$v) --top-module lth_eq_regs_tb \
	    $(WAIVERS) $(RTL) $(BENCH) || exit 1; \
	  for top in lth_eq_regs lth_eq_regs_tb; do \
	    slang -Wextra $(PARAMS_$$v) --top $$top $(RTL) $$([ $$top = lth_eq_regs ] || echo $(BENCH)) \
	      > $(BUILD_DIR)/slang.log 2>&1 || { cat $(BUILD_DIR)/slang.log; exit 1; }; \
	    ! grep -q "warning:" $(BUILD_DIR)/slang.log || { cat $(BUILD_DIR)/slang.log; exit 1; }; \
	  done; \
	  echo "$$v: lint clean"; \
	done

# A variant that does not build, or stops before its summary, counts as failed.
test:
	@passed=0; failed=0; \
	for v in $(VARIANTS); do \
	  if ! $(MAKE) --no-print-directory -s $(BUILD_DIR)/$$v/Vlth_eq_regs_tb; then \
	    echo "$$v: FAIL build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $(BUILD_DIR)/$$v/Vlth_eq_regs_tb +verilator+rand+reset+2 +SEED=$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_regs_$$v.dat) \
	    > $(BUILD_DIR)/$$v/run.log 2>&1; \
	  grep -E '^(PASS|FAIL|  FAIL)|Assertion failed' $(BUILD_DIR)/$$v/run.log | sed "s/^/$$v: /"; \
	  summary=$$(grep -E '^RESULT' $(BUILD_DIR)/$$v/run.log); \
	  if [ -z "$$summary" ]; then \
	    echo "$$v: FAIL no summary"; tail -5 $(BUILD_DIR)/$$v/run.log; \
	    failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo $$summary | awk '{print $$2}'))); \
	    failed=$$((failed + $$(echo $$summary | awk '{print $$4}'))); \
	  fi; \
	done; \
	echo "regs: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
