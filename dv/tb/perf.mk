# Performance targets at the top level: make -f dv/tb/perf.mk perf

REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB_DIR := $(REPO_DIR)/dv/tb
MODEL_DIR := $(REPO_DIR)/dv/model
CASES := $(REPO_DIR)/dv/tests/cases/perf_tests.txt

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= 2
OPT ?= -O0
BUILD_DIR ?= $(REPO_DIR)/build/perf
LOG_DIR := $(BUILD_DIR)/logs
DUT_F := $(REPO_DIR)/rtl/lth_cpr.f
CHECKERS_F := $(REPO_DIR)/rtl/checkers/lth_checkers.f
CHECKERS := $(addprefix $(REPO_DIR)/,$(shell cat $(CHECKERS_F) 2>/dev/null | grep -v '^\s*$$'))
RTL_SOURCES := $(addprefix $(REPO_DIR)/,$(shell cat $(DUT_F) 2>/dev/null | grep -v '^\s*$$'))
TB_SOURCES := $(MODEL_DIR)/lth_model_dpi_pkg.sv $(TB_DIR)/lth_tb_pkg.sv $(TB_DIR)/lth_tb_top.sv \
	$(TB_DIR)/lth_tests.sv $(TB_DIR)/lth_perf_tests.sv
TB_SOURCES += $(TB_DIR)/lth_tb_cover.sv $(TB_DIR)/lth_cover_tests.sv
MODEL_SOURCES := $(MODEL_DIR)/lth_model.cpp $(MODEL_DIR)/lth_model_dpi.cpp

# Builds: LANES HAS_ML HAS_CROSS HAS_TRACKER
params_default := 128 1 1 1
params_noml := 128 0 1 1

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-DECLFILENAME \
	--top-module lth_tb_top --timescale 1ns/1ps -j $(JOBS) \
	-MAKEFLAGS "OPT_FAST=$(OPT) OPT_SLOW=-O0" \
	-CFLAGS "-std=c++17 -O1 -I$(MODEL_DIR)" -I$(TB_DIR)

gflags = -GLANES=$(word 1,$(params_$(1))) -GHAS_ML=$(word 2,$(params_$(1))) \
	-GHAS_CROSS=$(word 3,$(params_$(1))) -GHAS_TRACKER=$(word 4,$(params_$(1)))

TOP_SV := $(TB_DIR)/lth_tb_top.sv

$(BUILD_DIR)/%/Vlth_tb_top: $(TOP_SV) $(RTL_SOURCES) $(CHECKERS) $(TB_SOURCES) $(MODEL_SOURCES) \
		$(MODEL_DIR)/lth_model.h
	@mkdir -p $(BUILD_DIR)/$*
	cd $(REPO_DIR) && $(VERILATOR) $(VFLAGS) $(call gflags,$*) --Mdir $(BUILD_DIR)/$* \
		-f $(DUT_F) $(CHECKERS) $(MODEL_DIR)/lth_model_dpi_pkg.sv $(TB_DIR)/lth_tb_pkg.sv \
		$(TOP_SV) $(MODEL_SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD_DIR)/$*/build.log; exit 1; }

perf-build: $(BUILD_DIR)/default/Vlth_tb_top $(BUILD_DIR)/noml/Vlth_tb_top

# One line per test in the case list: build, test, seed. The erfc checks
# read the figure file that their EVM run wrote. REUSE=1 runs the binaries
# as they stand, which saves the long LANES=128 compiles while iterating.
REUSE ?= 0

perf:
	@mkdir -p $(LOG_DIR)
	@rm -f $(LOG_DIR)/*.log $(LOG_DIR)/*.txt
	@builds=$$(grep -v '^\s*#' $(CASES) | awk 'NF && $$1 != "erfc" {print $$1}' | sort -u); \
	for b in $$builds; do \
		if [ "$(REUSE)" = 1 ] && [ -x $(BUILD_DIR)/$$b/Vlth_tb_top ]; then continue; fi; \
		$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) \
			$(BUILD_DIR)/$$b/Vlth_tb_top JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) \
			|| touch $(LOG_DIR)/build_failed.$$b; \
	done; \
	grep -v '^\s*#' $(CASES) | awk 'NF' | while read b t s; do \
		log=$(LOG_DIR)/$$t.log; \
		if [ "$$b" = erfc ]; then \
			$(PYTHON) $(REPO_DIR)/scripts/erfc_theory.py --name $$t $(LOG_DIR)/$$s > $$log 2>&1; \
			status=$$?; \
		elif [ -f $(LOG_DIR)/build_failed.$$b ]; then \
			echo "FAIL $$t build $$b failed" > $$log; status=1; \
		else \
			( cd $(LOG_DIR) && timeout 900 $(BUILD_DIR)/$$b/Vlth_tb_top +verilator+rand+reset+2 \
				+verilator+seed+$$s +TEST=$$t +SEED=$$s +FIGURE_DIR=$(LOG_DIR) ) > $$log 2>&1; \
			status=$$?; \
		fi; \
		grep -E "^FIGURE $$t " $$log; \
		if [ $$status -eq 0 ] && grep -q "^PASS $$t\$$" $$log \
			&& { [ "$$b" = erfc ] || grep -q "^TEST $$t seed $$s: PASS" $$log; }; then \
			echo "PASS $$t"; \
		else \
			reason=$$(grep -m1 -E "^FAIL $$t " $$log | cut -d' ' -f3-); \
			[ -z "$$reason" ] && reason=$$(grep -m1 -E "^FAIL|Error|error|Assertion" $$log); \
			[ -z "$$reason" ] && reason="exit $$status without a verdict"; \
			echo "FAIL $$t $$reason"; \
		fi; \
	done | tee $(LOG_DIR)/summary.txt; \
	passed=$$(grep -c "^PASS " $(LOG_DIR)/summary.txt); \
	failed=$$(grep -c "^FAIL " $(LOG_DIR)/summary.txt); \
	echo "perf: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean-perf:
	rm -rf $(BUILD_DIR)/default $(BUILD_DIR)/noml $(LOG_DIR)
