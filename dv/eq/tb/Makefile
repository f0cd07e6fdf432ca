# Top-level testbench of the equalizer: Verilator builds per variant and the test list

REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_DIR)/dv/eq/tb
MODEL_DIR := $(REPO_DIR)/dv/eq/model
CASES ?= $(REPO_DIR)/dv/eq/tests/cases/top_tests.txt
WIDE_CASES := $(REPO_DIR)/dv/eq/tests/cases/top_tests_l128.txt
PERF_CASES := $(REPO_DIR)/dv/eq/tests/cases/perf_tests.txt

VERILATOR ?= verilator
OPT ?= -O0
COPT ?= -O1
JOBS ?= 2
VARIANT ?= l16
BUILD_ROOT ?= $(REPO_DIR)/build/eq_tb
BUILD_DIR ?= $(BUILD_ROOT)/$(VARIANT)
DUT_F ?= $(REPO_DIR)/rtl/eq/lth_eq.f
CHECKERS_F ?= $(REPO_DIR)/rtl/eq/checkers/lth_eq_checkers.f
WAIVERS ?= $(REPO_DIR)/rtl/eq/lint/waivers.vlt
CHECKERS ?= $(addprefix $(REPO_DIR)/,$(shell cat $(CHECKERS_F) 2>/dev/null | grep -v '^\s*$$'))
TEST ?= identity
SEED ?= 1
# Coverage builds: extra Verilator options, and the folder for the data of
# each test run
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=
export TMPDIR ?= /tmp

# Variants: LANES
params_l8 := 8
params_l16 := 16
params_l128 := 128
PARAMS := $(params_$(VARIANT))
ifeq ($(PARAMS),)
$(error unknown VARIANT $(VARIANT))
endif

# Verilator's make file puts OPT_FAST last on the model's compile lines, after
# the -CFLAGS options, but first on those of the generated code. So at
# LANES = 8 and 16, OPT sets the model's optimization and COPT that of the
# generated code.
#
# The full-width build compiles each generated file on its own, with the
# precompiled header, instead of concatenating them into one file per job.
# Its constructors and settle code compile without optimization, and only the
# evaluation code and the model take COPT.
ifeq ($(VARIANT),l128)
CXX_OPT :=
MAKE_OPT := OPT_FAST=$(COPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COPT)
SPLIT_FLAGS := --output-groups 0
else
CXX_OPT := $(COPT)
MAKE_OPT := OPT_FAST=$(OPT) OPT_SLOW=-O0
SPLIT_FLAGS :=
endif

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-DECLFILENAME \
	--top-module lth_eq_tb_top --timescale 1ns/1ps -j $(JOBS) -MAKEFLAGS "$(MAKE_OPT)" \
	-CFLAGS "-std=c++17 $(CXX_OPT) -I$(MODEL_DIR)" -I$(TB_DIR) -GLANES=$(PARAMS) $(SPLIT_FLAGS) \
	$(COVERAGE_FLAGS)

SIM := $(BUILD_DIR)/Vlth_eq_tb_top
RTL_SOURCES := $(addprefix $(REPO_DIR)/,$(shell cat $(DUT_F) 2>/dev/null | grep -v '^\s*$$'))
TB_SOURCES := $(MODEL_DIR)/lth_eq_model_dpi_pkg.sv $(wildcard $(TB_DIR)/*.sv)
MODEL_SOURCES := $(MODEL_DIR)/lth_eq_model.cpp $(MODEL_DIR)/lth_eq_model_dpi.cpp

.PHONY: build build-perf run test test-wide test-perf clean

build: $(SIM)

# A missing RTL file fails the build instead of dropping out of the list
$(SIM): $(WAIVERS) $(RTL_SOURCES) $(CHECKERS) $(TB_SOURCES) $(MODEL_SOURCES) $(MODEL_DIR)/lth_eq_model.h
	@mkdir -p $(BUILD_DIR)
	cd $(REPO_DIR) && nice -n 10 $(VERILATOR) $(VFLAGS) --Mdir $(BUILD_DIR) $(WAIVERS) \
		-f $(DUT_F) $(CHECKERS) $(MODEL_DIR)/lth_eq_model_dpi_pkg.sv $(TB_DIR)/lth_eq_tb_top.sv \
		$(MODEL_SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
		|| { tail -40 $(BUILD_DIR)/build.log; exit 1; }

run: $(SIM)
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

# One line per test in the case list: variant, test, seed. VARIANTS picks some
# variants of the list, separated by commas, and TESTS and SEEDS extended
# regular expressions that a test's name and its seed must match. With PREBUILT=1 the binaries must
# already be up to date, as when the test runner has built them, and a stale
# or missing one fails its tests instead of being compiled again.
VARIANTS ?=
TESTS ?=
SEEDS ?=
SUITE ?= eq_top
comma := ,
VARIANT_LIST = $(subst $(comma), ,$(VARIANTS))
PREBUILT ?= 0
LOG_DIR ?= $(BUILD_ROOT)/logs
TIMEOUT ?= 1800

test:
	@mkdir -p $(LOG_DIR)
	@variants=$$(grep -v '^\s*#' $(CASES) | awk 'NF {print $$1}' | sort -u); \
	if [ -n "$(VARIANTS)" ]; then \
		variants=$$(for v in $$variants; do case " $(VARIANT_LIST) " in *" $$v "*) echo $$v;; esac; done); \
		[ -n "$$variants" ] || { echo "FAIL: no case of $(VARIANT_LIST) in $(CASES)"; echo "$(SUITE): 0 passed, 1 failed"; exit 1; }; \
	fi; \
	variants=$$(echo $$variants); \
	failed_builds=""; \
	for v in $$variants; do \
		if [ "$(PREBUILT)" = 1 ]; then \
			$(MAKE) --no-print-directory -s -q VARIANT=$$v $(BUILD_ROOT)/$$v/Vlth_eq_tb_top || failed_builds="$$failed_builds $$v"; \
		else \
			$(MAKE) --no-print-directory -s build VARIANT=$$v JOBS=$(JOBS) || failed_builds="$$failed_builds $$v"; \
		fi; \
	done; \
	grep -v '^\s*#' $(CASES) | awk 'NF' | while read v t s; do \
		case " $$variants " in *" $$v "*) ;; *) continue;; esac; \
		if [ -n '$(TESTS)' ] && ! echo "$$t" | grep -Eq -- '$(TESTS)'; then continue; fi; \
		if [ -n '$(SEEDS)' ] && ! echo "$$s" | grep -Eq -- '$(SEEDS)'; then continue; fi; \
		log=$(LOG_DIR)/$$v.$$t.$$s.log; \
		case " $$failed_builds " in *" $$v "*) echo "TEST $$t seed $$s: FAIL (build $$v)" > $$log; \
			echo "$$v $$t $$s FAIL build"; continue;; esac; \
		timeout $(TIMEOUT) $(BUILD_ROOT)/$$v/Vlth_eq_tb_top +verilator+rand+reset+2 +verilator+seed+$$s \
			+TEST=$$t +SEED=$$s $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/eq_top_$${v}_$${t}_$${s}.dat) \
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
	echo "$(SUITE): $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# The LANES = 128 build takes far longer to compile than the whole main list
WIDE_LOG_DIR := $(if $(filter command line,$(origin LOG_DIR)),$(LOG_DIR),$(BUILD_ROOT)/logs_wide)

test-wide:
	$(MAKE) --no-print-directory test CASES=$(WIDE_CASES) LOG_DIR=$(WIDE_LOG_DIR)

# Target measurements. The LANES = 16 rows run on a binary of their own, built
# with PERF_OPT into PERF_ROOT, because the model takes most of their run time
# and OPT = -O0 leaves it unoptimized. The LANES = 128 rows share the
# full-width binary of test-wide. VARIANTS picks one of the two parts, and
# each part closes with its own line.
PERF_OPT ?= -O2
PERF_ROOT ?= $(BUILD_ROOT)/perf
PERF_LOG_DIR := $(if $(filter command line,$(origin LOG_DIR)),$(LOG_DIR),$(BUILD_ROOT)/logs_perf)
PERF_VARIANTS := $(or $(VARIANT_LIST),l16 l128)

build-perf:
	$(MAKE) --no-print-directory build VARIANT=l16 BUILD_ROOT=$(PERF_ROOT) OPT=$(PERF_OPT)

test-perf:
	@status=0; \
	for v in $(PERF_VARIANTS); do \
		case $$v in \
			l16) root=$(PERF_ROOT); opt="OPT=$(PERF_OPT)";; \
			*) root=$(BUILD_ROOT); opt=;; \
		esac; \
		$(MAKE) --no-print-directory test CASES=$(PERF_CASES) SUITE=eq_perf VARIANTS=$$v \
			BUILD_ROOT=$$root $$opt LOG_DIR=$(PERF_LOG_DIR)/$$v || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_ROOT)
