# Performance targets at the top level: make -f dv/cpr/tb/perf.mk perf

REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_DIR)/dv/cpr/tb
CASES := $(REPO_DIR)/dv/cpr/tests/cases/perf_tests.txt

PYTHON ?= python3
JOBS ?= 2
BUILD_DIR ?= $(REPO_DIR)/build/perf
LOG_DIR ?= $(BUILD_DIR)/logs

# The perf builds are testbench variants, built once under TB_BUILD_ROOT and
# shared with the top-level tests of the same variant
TB_BUILD_ROOT ?= $(BUILD_DIR)
variant_default := l128
variant_noml := l128_noml
variant_nocross := l128_nocross
variant_notrk := l128_notrk
PERF_BUILDS := default noml nocross notrk

# Shell case that sets v to the testbench variant of build $b, or to nothing
close := )
variant_case = case $$b in $(foreach p,$(PERF_BUILDS),$(p)$(close) v=$(variant_$(p));;) *$(close) v=;; esac

perf-build:
	for b in $(BUILDS); do \
		$(variant_case); \
		[ -n "$$v" ] || { echo "unknown build $$b"; exit 1; }; \
		$(MAKE) -C $(TB_DIR) build VARIANT=$$v BUILD_ROOT=$(TB_BUILD_ROOT) BUILD_DIR=$(TB_BUILD_ROOT)/$$v \
			JOBS=$(JOBS) || exit 1; \
	done

# One line per test in the case list: build, test, seed. The erfc checks
# read the figure file that their EVM or BER run wrote, so they go with the build
# named after the colon of their first column (erfc:notrk), or with the
# default build. BUILDS picks some builds of the list. TESTS and EXCLUDE,
# extended regular expressions, pick tests by name and leave some out, so that
# one pattern can split the list in two. An erfc check needs that run in the
# same pick. REUSE=1 runs the binaries as they stand, which saves the long
# LANES=128 compiles while iterating, and PREBUILT=1 runs them only if they are
# up to date and fails them otherwise.
BUILDS ?= default noml
TESTS ?= .
EXCLUDE ?=
REUSE ?= 0
PREBUILT ?= 0

perf:
	@mkdir -p $(LOG_DIR)
	@rm -f $(LOG_DIR)/*.log $(LOG_DIR)/*.txt
	@builds=$$(grep -v '^\s*#' $(CASES) | awk 'NF && $$1 !~ /^erfc/ {print $$1}' | sort -u); \
	builds=$$(for b in $$builds; do case " $(BUILDS) " in *" $$b "*) echo $$b;; esac; done); \
	builds=$$(echo $$builds); \
	[ -n "$$builds" ] || { echo "FAIL no case of $(BUILDS) in $(CASES)"; echo "perf: 0 passed, 1 failed"; exit 1; }; \
	for b in $$builds; do \
		$(variant_case); \
		v=$${v:-unknown}; \
		sim=$(TB_BUILD_ROOT)/$$v/Vlth_tb_top; \
		if [ "$(REUSE)" = 1 ] && [ -x $$sim ]; then continue; fi; \
		if [ "$(PREBUILT)" = 1 ]; then \
			$(MAKE) --no-print-directory -s -q -C $(TB_DIR) VARIANT=$$v BUILD_ROOT=$(TB_BUILD_ROOT) BUILD_DIR=$(TB_BUILD_ROOT)/$$v $$sim \
				|| touch $(LOG_DIR)/build_failed.$$b; \
		else \
			$(MAKE) --no-print-directory -s -C $(TB_DIR) build VARIANT=$$v BUILD_ROOT=$(TB_BUILD_ROOT) BUILD_DIR=$(TB_BUILD_ROOT)/$$v \
				JOBS=$(JOBS) || touch $(LOG_DIR)/build_failed.$$b; \
		fi; \
	done; \
	grep -v '^\s*#' $(CASES) | awk 'NF' | while read b t s; do \
		case "$$b" in erfc) b_run=default;; erfc:*) b_run=$${b#erfc:};; *) b_run=$$b;; esac; \
		case " $$builds " in *" $$b_run "*) ;; *) continue;; esac; \
		echo "$$t" | grep -qE '$(TESTS)' || continue; \
		if [ -n '$(EXCLUDE)' ] && echo "$$t" | grep -qE '$(EXCLUDE)'; then continue; fi; \
		log=$(LOG_DIR)/$$t.log; \
		$(variant_case); \
		sim=$${v:+$(TB_BUILD_ROOT)/$$v/Vlth_tb_top}; \
		if [ "$${b%%:*}" = erfc ]; then \
			$(PYTHON) $(REPO_DIR)/scripts/erfc_theory.py --name $$t $(LOG_DIR)/$$s > $$log 2>&1; \
			status=$$?; \
		elif [ -f $(LOG_DIR)/build_failed.$$b ] || [ -z "$$sim" ]; then \
			echo "FAIL $$t build $$b failed" > $$log; status=1; \
		else \
			( cd $(LOG_DIR) && timeout 900 $$sim +verilator+rand+reset+2 \
				+verilator+seed+$$s +TEST=$$t +SEED=$$s +FIGURE_DIR=$(LOG_DIR) ) > $$log 2>&1; \
			status=$$?; \
		fi; \
		grep -E "^FIGURE $$t " $$log; \
		if [ $$status -eq 0 ] && grep -q "^PASS $$t\$$" $$log \
			&& { [ "$${b%%:*}" = erfc ] || grep -q "^TEST $$t seed $$s: PASS" $$log; }; then \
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
	if [ $$((passed + failed)) -eq 0 ]; then \
		echo "FAIL no case of $(BUILDS) matches $(TESTS)"; failed=1; \
	fi; \
	echo "perf: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean-perf:
	rm -rf $(LOG_DIR)
