# Top-level testbench: Verilator builds per variant and the test list

REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_DIR)/dv/cpr/tb
MODEL_DIR := $(REPO_DIR)/dv/cpr/model
CASES ?= $(REPO_DIR)/dv/cpr/tests/cases/top_tests.txt
WIDE_CASES := $(REPO_DIR)/dv/cpr/tests/cases/top_tests_l128.txt

VERILATOR ?= verilator
OPT ?= -O0
# C++ optimization of every file of a build, the model included. Without it a
# full-width build compiles in about 60% of the CPU time, but its runs take
# several times longer.
COPT ?= -O1
JOBS ?= 2
VARIANT ?= l16
BUILD_ROOT ?= $(REPO_DIR)/build/tb
BUILD_DIR ?= $(BUILD_ROOT)/$(VARIANT)
DUT_F ?= $(REPO_DIR)/rtl/cpr/lth_cpr.f
CHECKERS_F ?= $(REPO_DIR)/rtl/cpr/checkers/lth_checkers.f
CHECKERS ?= $(addprefix $(REPO_DIR)/,$(shell cat $(CHECKERS_F) 2>/dev/null | grep -v '^\s*$$'))
EXTRA_SOURCES ?=
TEST ?= regs
SEED ?= 1
# Coverage builds: extra Verilator options, and the folder for the data of
# each test run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=
RUN_TIMEOUT ?= 600

# Variants: LANES HAS_ML HAS_CROSS HAS_TRACKER
params_l16 := 16 1 1 1
params_l16_noml := 16 0 1 1
params_l16_nocross := 16 1 0 1
params_l16_notrk := 16 1 1 0
params_l4 := 4 1 1 1
params_l4_noml := 4 0 1 1
params_l4_nocross := 4 1 0 1
params_l4_notrk := 4 1 1 0
params_l64_noml := 64 0 1 1
params_l128 := 128 1 1 1
params_l128_noml := 128 0 1 1
params_l128_nocross := 128 1 0 1
params_l128_notrk := 128 1 1 0
PARAMS := $(params_$(VARIANT))
ifeq ($(PARAMS),)
$(error unknown VARIANT $(VARIANT))
endif

GFLAGS := -GLANES=$(word 1,$(PARAMS)) -GHAS_ML=$(word 2,$(PARAMS)) \
	-GHAS_CROSS=$(word 3,$(PARAMS)) -GHAS_TRACKER=$(word 4,$(PARAMS))

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style -Wno-DECLFILENAME \
	--top-module lth_tb_top --timescale 1ns/1ps -j $(JOBS) -MAKEFLAGS "OPT_FAST=$(OPT) OPT_SLOW=-O0" \
	-CFLAGS "-std=c++17 $(COPT) -I$(MODEL_DIR)" -I$(TB_DIR) -y $(REPO_DIR)/rtl/cpr $(COVERAGE_FLAGS)

# The full-width builds verilate each per-lane block once and reuse it in
# every lane, which cuts the C++ they compile
HIER ?= $(if $(filter 128,$(word 1,$(PARAMS))),1,0)
HIER_FLAGS := $(if $(filter 1,$(HIER)),--hierarchical $(TB_DIR)/hier.vlt)

SIM := $(BUILD_DIR)/Vlth_tb_top
RTL_SOURCES := $(addprefix $(REPO_DIR)/,$(shell cat $(DUT_F) 2>/dev/null | grep -v '^\s*$$'))
TB_SOURCES := $(MODEL_DIR)/lth_model_dpi_pkg.sv $(TB_DIR)/lth_tb_pkg.sv $(TB_DIR)/lth_tb_top.sv \
	$(TB_DIR)/lth_tests.sv $(TB_DIR)/lth_perf_tests.sv
TB_SOURCES += $(TB_DIR)/lth_tb_cover.sv $(TB_DIR)/lth_cover_tests.sv $(TB_DIR)/lth_soak_test.sv
MODEL_SOURCES := $(MODEL_DIR)/lth_model.cpp $(MODEL_DIR)/lth_model_dpi.cpp

.PHONY: build run test test-wide clean

build: $(SIM)

$(SIM): $(RTL_SOURCES) $(CHECKERS) $(TB_SOURCES) $(MODEL_SOURCES) $(MODEL_DIR)/lth_model.h $(EXTRA_SOURCES) \
		$(TB_DIR)/hier.vlt
	@mkdir -p $(BUILD_DIR)
	cd $(REPO_DIR) && $(VERILATOR) $(VFLAGS) $(GFLAGS) $(HIER_FLAGS) --Mdir $(BUILD_DIR) \
		-f $(DUT_F) $(CHECKERS) $(MODEL_DIR)/lth_model_dpi_pkg.sv \
		$(TB_DIR)/lth_tb_pkg.sv $(TB_DIR)/lth_tb_top.sv \
		$(MODEL_SOURCES) $(EXTRA_SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
		|| { tail -40 $(BUILD_DIR)/build.log; exit 1; }

run: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

# One line per test in the case list: variant, test, seed. VARIANTS picks
# some variants of the list, separated by commas. With PREBUILT=1 the
# binaries must already be up to date, as when the test runner has built
# them, and a stale or missing one fails its tests instead of being compiled
# again.
VARIANTS ?=
comma := ,
VARIANT_LIST = $(subst $(comma), ,$(VARIANTS))
PREBUILT ?= 0
LOG_DIR ?= $(BUILD_ROOT)/logs

test:
	@mkdir -p $(LOG_DIR)
	@variants=$$(grep -v '^\s*#' $(CASES) | awk 'NF {print $$1}' | sort -u); \
	if [ -n "$(VARIANTS)" ]; then \
		variants=$$(for v in $$variants; do case " $(VARIANT_LIST) " in *" $$v "*) echo $$v;; esac; done); \
		[ -n "$$variants" ] || { echo "FAIL: no case of $(VARIANT_LIST) in $(CASES)"; echo "top: 0 passed, 1 failed"; exit 1; }; \
	fi; \
	variants=$$(echo $$variants); \
	failed_builds=""; \
	for v in $$variants; do \
		if [ "$(PREBUILT)" = 1 ]; then \
			$(MAKE) --no-print-directory -s -q VARIANT=$$v $(BUILD_ROOT)/$$v/Vlth_tb_top || failed_builds="$$failed_builds $$v"; \
		else \
			$(MAKE) --no-print-directory -s build VARIANT=$$v JOBS=$(JOBS) || failed_builds="$$failed_builds $$v"; \
		fi; \
	done; \
	grep -v '^\s*#' $(CASES) | awk 'NF' | while read v t s; do \
		case " $$variants " in *" $$v "*) ;; *) continue;; esac; \
		log=$(LOG_DIR)/$$v.$$t.$$s.log; \
		case " $$failed_builds " in *" $$v "*) echo "TEST $$t seed $$s: FAIL (build $$v)" > $$log; \
			echo "$$v $$t $$s FAIL build"; continue;; esac; \
		timeout $(RUN_TIMEOUT) $(BUILD_ROOT)/$$v/Vlth_tb_top +verilator+rand+reset+2 +verilator+seed+$$s \
			+TEST=$$t +SEED=$$s $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/top_$${v}_$${t}_$${s}.dat) \
			> $$log 2>&1; status=$$?; \
		if [ $$status -eq 0 ] && grep -q "^TEST $$t seed $$s: PASS" $$log; then \
			echo "$$v $$t $$s PASS"; \
		else \
			reason=$$(grep -m1 "^FAIL test=" $$log | sed "s/.* field=//"); \
			[ -n "$$reason" ] || reason=$$(grep -m1 "Error\|error" $$log); \
			[ -n "$$reason" ] || reason="exit $$status without a verdict"; \
			echo "$$v $$t $$s FAIL $$reason"; grep -m1 "^FAIL\|Error\|error" $$log | sed 's/^/  /'; \
		fi; \
	done | tee $(LOG_DIR)/summary.txt; \
	passed=$$(grep -c "^[^ ].* PASS$$" $(LOG_DIR)/summary.txt); \
	failed=$$(grep -c "^[^ ].* FAIL" $(LOG_DIR)/summary.txt); \
	if [ $$((passed + failed)) -eq 0 ]; then echo "FAIL: no test ran"; failed=1; fi; \
	echo "top: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The LANES = 128 builds take far longer to compile than the whole main list
test-wide:
	$(MAKE) --no-print-directory test CASES=$(WIDE_CASES)

clean:
	rm -rf $(BUILD_ROOT)
