# Louth-CPR make targets
SHELL := /bin/bash
BUILD_DIR ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
export TMPDIR ?= /tmp

RTL_F := rtl/cpr/lth_cpr.f
CHECKERS_F := rtl/cpr/checkers/lth_checkers.f
BUILDS := default no_ml no_cross no_tracker
EQ_RTL_F := rtl/eq/lth_eq.f
EQ_CHECKERS_F := rtl/eq/checkers/lth_eq_checkers.f
EQ_LANES := 8 16 128
FORMAL_PROOFS := unwrap window_sum history slip_vote commit copies
EQ_FORMAL_PROOFS := loop_queue bank_swap commit fft8
STEP_RATE_SETTINGS := a4_255_128_300 ratio_255_128_300 a4_127_64_300 a4_17_128_300 a4_31_16_300 \
	ratio_17_128_300 a4_7_4_100

params_default :=
params_no_ml := HAS_ML=0
params_no_cross := HAS_CROSS=0
params_no_tracker := HAS_TRACKER=0

# Elaboration runs at reduced LANES so Yosys stays within minutes; every module
# and every generate branch that depends on the build options is still read.
ELAB_LANES ?= 16

.PHONY: all ci lint elab test coverage synth synth-cpr synth-eq synth-flat synth-lane formal mutants pnr gate sweep-noml clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix formal-,$(FORMAL_PROOFS)) \
	$(addprefix formal-eq-,$(EQ_FORMAL_PROOFS)) \
	$(addprefix lint-eq-,$(EQ_LANES)) $(addprefix elab-eq-,$(EQ_LANES)) \
	step-rate-cpr step-rate-cpr-build $(addprefix step-rate-cpr-,$(STEP_RATE_SETTINGS))

all: ci

# Every part runs even when an earlier one fails, and ci fails if any did.
# The test runner's closing line is repeated last, so that it closes the log.
# The mutants need no full-width build, so they run beside the test suites,
# which spend most of their time waiting on the full-width compiles. Lint and
# elaboration run inside the test pool on the cores that its long builds
# leave idle. The pool lists each one that ended clean, and one missing from
# that list fails ci. Yosys peaks at about 14 GB elaborating the equalizer at
# LANES = 128, so the pool runs it beside one full-width build at most.
CI_MUTANT_ROWS ?= $(shell echo $$(( $(JOBS) / 4 > 1 ? $(JOBS) / 4 : 1 )))
CI_CHECKS = $(LINT_TARGETS) $(ELAB_TARGETS)

ci:
	@failed=""; \
	rm -f $(BUILD_DIR)/checks.txt; \
	POOL_CHECKS="$(CI_CHECKS)" MUTANTS_JOBS=$(CI_MUTANT_ROWS) $(MAKE) -k -j2 test mutants || failed="$$failed test-mutants"; \
	for check in $(CI_CHECKS); do \
	  grep -qx "$$check" $(BUILD_DIR)/checks.txt 2>/dev/null || { failed=" lint-elab$$failed"; break; }; \
	done; \
	$(MAKE) -k -j2 coverage formal || failed="$$failed coverage-formal"; \
	if [ -n "$$failed" ]; then echo "ci: failed in$$failed"; exit 1; fi; \
	echo "ci: every part passed"; \
	cat $(BUILD_DIR)/closing.txt

LINT_TARGETS := $(addprefix lint-,$(BUILDS)) $(addprefix lint-eq-,$(EQ_LANES))

lint: $(LINT_TARGETS)

# Size casts on parameterized widths are needed in some builds and redundant in
# others, so slang's useless-cast warning is off.
SLANG_WAIVERS := -Wno-useless-cast

# Verilator and slang on one top. Arguments: log name, waivers, file lists,
# top and parameters
define lint_recipe
	@mkdir -p $(BUILD_DIR)/lint
	verilator --lint-only -Wall $(2) $(addprefix -f ,$(3)) --top-module $(4) $(addprefix -G,$(5))
	set -o pipefail; slang --quiet -Wextra $(SLANG_WAIVERS) $(addprefix -f ,$(3)) --top $(4) \
		$(addprefix -G ,$(5)) 2>&1 | tee $(BUILD_DIR)/lint/slang-$(1).log
	@! grep -q "warning:" $(BUILD_DIR)/lint/slang-$(1).log
	@echo "lint-$(1): clean"
endef

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call lint_recipe,$*,rtl/cpr/lint/waivers.vlt,$(RTL_F) $(CHECKERS_F),lth_cpr,$(params_$*))

# The equalizer at each LANES that its tests use
$(addprefix lint-eq-,$(EQ_LANES)): lint-eq-%:
	$(call lint_recipe,eq-$*,rtl/eq/lint/waivers.vlt,$(EQ_RTL_F) $(EQ_CHECKERS_F),lth_eq,LANES=$*)

ELAB_TARGETS := $(addprefix elab-,$(BUILDS)) $(addprefix elab-eq-,$(EQ_LANES))

elab: $(ELAB_TARGETS)

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	scripts/elab.sh $(BUILD_DIR)/elab/$*.log $(RTL_F) lth_cpr LANES=$(ELAB_LANES) $(params_$*)

$(addprefix elab-eq-,$(EQ_LANES)): elab-eq-%:
	@mkdir -p $(BUILD_DIR)/elab
	scripts/elab.sh $(BUILD_DIR)/elab/eq-$*.log $(EQ_RTL_F) lth_eq LANES=$*

test:
	scripts/run_tests.sh $(BUILD_DIR) $(JOBS)

# The two blocks' runs are bound by their longest suites, so they run side by
# side with half the jobs each, and each prints its own log when both are done.
COVERAGE_JOBS = $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))

coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	@status=0; \
	scripts/coverage.py $(BUILD_DIR)/coverage $(COVERAGE_JOBS) --block cpr $(COVERAGE_ARGS) > $(BUILD_DIR)/coverage/cpr.log 2>&1 & cpr=$$!; \
	scripts/coverage.py $(BUILD_DIR)/coverage $(COVERAGE_JOBS) --block eq $(COVERAGE_ARGS) > $(BUILD_DIR)/coverage/eq.log 2>&1 & eq=$$!; \
	wait $$cpr || status=1; \
	wait $$eq || status=1; \
	cat $(BUILD_DIR)/coverage/cpr.log $(BUILD_DIR)/coverage/eq.log; \
	exit $$status

# Proofs of both blocks run side by side; -k lets every proof finish and report.
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-eq-,$(EQ_FORMAL_PROOFS))

formal:
	$(MAKE) -k -j$(words $(FORMAL_TARGETS)) $(FORMAL_TARGETS)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	$(MAKE) -C dv/cpr/formal/$* formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal_$*

$(addprefix formal-eq-,$(EQ_FORMAL_PROOFS)): formal-eq-%:
	$(MAKE) -C dv/eq/formal/$* formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal_eq_$*

# Build options of the full-size run, such as HAS_ML=0
SYNTH_PARAMS ?=

# Both blocks run even when the first fails
synth:
	@status=0; \
	$(MAKE) synth-cpr || status=1; \
	$(MAKE) synth-eq || status=1; \
	exit $$status

synth-cpr:
	scripts/synth.sh $(BUILD_DIR)/synth $(SYNTH_PARAMS)

# The equalizer's jobs in syn/synth_eq_jobs.txt; SYNTH_EQ_JOBS picks some of them
SYNTH_EQ_JOBS ?=

synth-eq:
	scripts/synth_eq.sh $(BUILD_DIR)/synth_eq $(SYNTH_EQ_JOBS)

synth-flat:
	scripts/synth_flat.sh $(BUILD_DIR)/synth_flat

synth-lane:
	scripts/synth_lane.sh $(BUILD_DIR)/synth_lane

gate:
	scripts/gate_check.sh $(BUILD_DIR)/gate

# Seeds per setting, testbench variants without the ML stage, and an extended
# regular expression that picks lines of the plan, which read "variant test n1
# pilots vote hold level seed angle". The pattern is passed unexpanded, so an
# end anchor needs no doubled dollar.
SWEEP_RUNS ?= 16
SWEEP_VARIANTS ?= l128_noml,l64_noml,l16_noml
SWEEP_SELECT ?= .

sweep-noml:
	scripts/noml_sweep.sh $(BUILD_DIR)/sweep_noml $(SWEEP_RUNS) $(JOBS) $(SWEEP_VARIANTS) '$(value SWEEP_SELECT)'

# Spurious stage-1 unwrap steps of the model on 16QAM at 18.4 dB and zero
# linewidth, one line a setting of STEP_RATE_SETTINGS (table_N1_LANES_RUNS).
# Each run has its own carrier phase. The settings are listed longest first,
# and the set takes up to half an hour on four jobs, so it stays out of ci.
# JOBS given on the command line sets the jobs here too.
STEP_RATE_RUN_SYMBOLS ?= 1000000
STEP_RATE_JOBS = $(if $(filter file,$(origin JOBS)),4,$(JOBS))
STEP_RATE_TARGETS = $(addprefix step-rate-cpr-,$(STEP_RATE_SETTINGS))

step-rate-cpr: step-rate-cpr-build
	@rm -f $(BUILD_DIR)/step_rate/*.txt
	@status=0; start=$$SECONDS; \
	$(MAKE) -k -j$(STEP_RATE_JOBS) $(STEP_RATE_TARGETS) || status=1; \
	for setting in $(STEP_RATE_SETTINGS); do \
	  file=$(BUILD_DIR)/step_rate/$$setting.txt; \
	  if [ "$$(grep -c '^step-rate ' $$file 2>/dev/null)" = 1 ]; then grep '^step-rate ' $$file; \
	  else echo "step-rate-cpr: no line for $$setting"; status=1; fi; \
	done; \
	echo "step-rate-cpr: $(words $(STEP_RATE_SETTINGS)) settings in $$((SECONDS - start)) s"; \
	exit $$status

step-rate-cpr-build:
	$(MAKE) -C dv/cpr/model step-rate BUILD_DIR=$(abspath $(BUILD_DIR))/step_rate

$(STEP_RATE_TARGETS): step-rate-cpr-%: step-rate-cpr-build
	$(BUILD_DIR)/step_rate/step_rate --table $(word 1,$(subst _, ,$*)) --n1 $(word 2,$(subst _, ,$*)) \
		--lanes $(word 3,$(subst _, ,$*)) --runs $(word 4,$(subst _, ,$*)) \
		--symbols $$(( $(word 4,$(subst _, ,$*)) * $(STEP_RATE_RUN_SYMBOLS) )) > $(BUILD_DIR)/step_rate/$*.txt

# Each block's table runs on its own and closes with its own summary. Both
# run even when the first fails.
mutants:
	@status=0; \
	scripts/mutants.sh $(BUILD_DIR)/mutants || status=1; \
	MUTANTS_TABLE=dv/eq/mutants/mutants.tsv MUTANTS_UNITS_FILE=dv/eq/mutants/units.txt \
	  MUTANTS_LABEL="mutants eq" scripts/mutants.sh $(BUILD_DIR)/mutants_eq || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)

include syn/pnr/pnr.mk
