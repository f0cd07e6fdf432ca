# Unit test of lth_regs in every shipped build and one small-LANES build
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_regs
SEED ?= 1
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

RTL := $(ROOT)/rtl/cpr/lth_pkg.sv \
       $(ROOT)/rtl/cpr/lth_regs_stats.sv \
       $(ROOT)/rtl/cpr/lth_regs.sv \
       $(ROOT)/rtl/cpr/checkers/lth_regs_checker.sv
BENCH := $(ROOT)/dv/cpr/unit/regs/lth_regs_tb.sv
DPI := $(ROOT)/dv/cpr/unit/regs/regs_header.c
HEADER := $(ROOT)/sw/lth_cpr_regs.h

VARIANTS := default no_ml no_cross no_tracker lanes8
PARAMS_default :=
PARAMS_no_ml := -GHAS_ML=0
PARAMS_no_cross := -GHAS_CROSS=0
PARAMS_no_tracker := -GHAS_TRACKER=0
PARAMS_lanes8 := -GLANES=8

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) \
	--x-initial unique --x-assign unique \
	-Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style \
	-CFLAGS -I$(ROOT)/sw --top-module lth_regs_tb $(COVERAGE_FLAGS)

.PHONY: test build clean

build: $(foreach v,$(VARIANTS),$(BUILD_DIR)/$(v)/Vlth_regs_tb)

$(BUILD_DIR)/%/Vlth_regs_tb: $(RTL) $(BENCH) $(DPI) $(HEADER)
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(VERILATOR_FLAGS) $(PARAMS_$*) --Mdir $(BUILD_DIR)/$* -o Vlth_regs_tb \
		$(RTL) $(BENCH) $(DPI) > $(BUILD_DIR)/$*/build.log 2>&1 \
		|| { cat $(BUILD_DIR)/$*/build.log; exit 1; }

# A variant that does not build, or stops before its summary, counts as failed.
test:
	@passed=0; failed=0; \
	for v in $(VARIANTS); do \
	  if ! $(MAKE) --no-print-directory -s $(BUILD_DIR)/$$v/Vlth_regs_tb; then \
	    echo "$$v: FAIL build"; failed=$$((failed + 1)); continue; \
	  fi; \
	  $(BUILD_DIR)/$$v/Vlth_regs_tb +verilator+rand+reset+2 +SEED=$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/regs_$$v.dat) \
	    > $(BUILD_DIR)/$$v/run.log 2>&1; \
	  grep -E '^(PASS|FAIL|  FAIL|build)' $(BUILD_DIR)/$$v/run.log | sed "s/^/$$v: /"; \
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
