# Unit tests of lth_stage2 in small builds of every shipped option set, and of
# the slicer on its own
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/unit_stage2
SEED ?= 1
JOBS ?= 2
# Coverage builds: extra Verilator options and the folder for run data
COVERAGE_FLAGS ?=
COVERAGE_DIR ?=

RTL := $(ROOT)/rtl/cpr/lth_pkg.sv \
       $(ROOT)/rtl/cpr/lth_beat_hold.sv \
       $(ROOT)/rtl/common/lth_delay_mem.sv \
       $(ROOT)/rtl/cpr/lth_norm.sv \
       $(ROOT)/rtl/cpr/lth_window_sum.sv \
       $(ROOT)/rtl/cpr/lth_cordic_stages.sv \
       $(ROOT)/rtl/cpr/lth_cordic_rotate.sv \
       $(ROOT)/rtl/cpr/lth_cordic_paired.sv \
       $(ROOT)/rtl/cpr/lth_slicer.sv \
       $(ROOT)/rtl/cpr/lth_slicer_thresholds.sv \
       $(ROOT)/rtl/cpr/lth_stage2_cfg.sv \
       $(ROOT)/rtl/cpr/lth_stage2.sv \
       $(ROOT)/rtl/cpr/checkers/lth_window_sum_checker.sv \
       $(ROOT)/rtl/cpr/checkers/lth_stage2_checker.sv \
       $(ROOT)/rtl/cpr/checkers/lth_stage2_cfg_checker.sv
MODEL := $(ROOT)/dv/cpr/unit/stage2/tb_stage2_model_pkg.sv
BENCHES := $(ROOT)/dv/cpr/unit/stage2/tb_stage2.sv $(ROOT)/dv/cpr/unit/stage2/tb_slicer.sv

VARIANTS := lanes4 lanes8 no_ml no_cross slicer slicer_square
PARAMS_lanes4 := --top-module tb_stage2 -GLANES=4
PARAMS_lanes8 := --top-module tb_stage2 -GLANES=8
PARAMS_no_ml := --top-module tb_stage2 -GLANES=4 -GHAS_ML=0
PARAMS_no_cross := --top-module tb_stage2 -GLANES=8 -GHAS_CROSS=0
PARAMS_slicer := --top-module tb_slicer
PARAMS_slicer_square := --top-module tb_slicer -GHAS_CROSS=0

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) \
	--x-initial unique --x-assign unique \
	-Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style $(COVERAGE_FLAGS)

.PHONY: test build clean

build: $(foreach v,$(VARIANTS),$(BUILD_DIR)/$(v)/Vtb)

$(BUILD_DIR)/%/Vtb: $(RTL) $(MODEL) $(BENCHES)
	@mkdir -p $(BUILD_DIR)/$*
	verilator $(VERILATOR_FLAGS) $(PARAMS_$*) --Mdir $(BUILD_DIR)/$* -o Vtb \
		$(RTL) $(MODEL) $(BENCHES) > $(BUILD_DIR)/$*/build.log 2>&1 \
		|| { cat $(BUILD_DIR)/$*/build.log; exit 1; }

# A variant that does not build, or ends without PASS, counts as failed.
test: build
	@passed=0; failed=0; \
	for v in $(VARIANTS); do \
	  $(BUILD_DIR)/$$v/Vtb +verilator+rand+reset+2 +SEED=$(SEED) $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/stage2_$$v.dat) \
	    > $(BUILD_DIR)/$$v/run.log 2>&1; \
	  status=$$?; \
	  grep -E '^(stage2|slicer|FAIL)' $(BUILD_DIR)/$$v/run.log | head -5 | sed "s/^/$$v: /"; \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $(BUILD_DIR)/$$v/run.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    tail -5 $(BUILD_DIR)/$$v/run.log; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "stage2: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
