# Layout of one Louth-CPR unit on ASAP7, chosen by PNR_DESIGN
PNR_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
PNR_REPO := $(abspath $(PNR_DIR)/../..)

PNR_DESIGN ?= window_sum

# Per-lane chains as one lane between registers
pnr_top_window_sum := lth_lane_window_sum
pnr_top_paired := lth_lane_paired
pnr_top_polar := lth_lane_polar
pnr_top_arg := lth_lane_arg
pnr_top_norm := lth_lane_norm
pnr_top_nco_rotate := lth_lane_nco_rotate
pnr_top_x1_rotate := lth_lane_x1_rotate
pnr_top_slicer := lth_lane_slicer

# Shared units at reduced LANES
pnr_top_ingress := lth_ingress
pnr_top_freq_tracker := lth_freq_tracker
pnr_top_unwrap := lth_unwrap
pnr_top_slip := lth_slip
pnr_top_regs := lth_regs

# At 16 lanes the window sum already takes 35,000 cells, so it is laid out at
# 8 lanes. The shared units run at 4 lanes to keep each layout short.
pnr_params_window_sum := LANES 8
pnr_params_ingress := LANES 4
pnr_params_freq_tracker := LANES 4
pnr_params_unwrap := LANES 4
pnr_params_slip := LANES 4
pnr_params_regs := LANES 4

# Equalizer units, read from the equalizer's file list. One bin pair of the
# filter is laid out at full size.
pnr_top_eq_filter_bin := lth_eq_filter_bin
pnr_params_eq_filter_bin := LANES 128 PAIR 0
pnr_list_eq_filter_bin := rtl/eq/lth_eq.f

ifeq ($(pnr_top_$(PNR_DESIGN)),)
$(error PNR_DESIGN $(PNR_DESIGN) is not a known layout)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(pnr_top_$(PNR_DESIGN))
export DESIGN_NICKNAME = $(PNR_DESIGN)
export VERILOG_TOP_PARAMS = $(pnr_params_$(PNR_DESIGN))

PNR_LIST := $(or $(pnr_list_$(PNR_DESIGN)),rtl/cpr/lth_cpr.f)
export VERILOG_FILES = $(addprefix $(PNR_REPO)/,$(shell cat $(PNR_REPO)/$(PNR_LIST))) \
	$(wildcard $(PNR_REPO)/syn/lane/$(DESIGN_NAME).sv)
export SDC_FILE = $(PNR_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60

# Hold is repaired with a small margin so that the fast corner keeps positive
# slack after detailed routing moves the wires a little.
export HOLD_SLACK_MARGIN ?= 20

export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_report.tcl
