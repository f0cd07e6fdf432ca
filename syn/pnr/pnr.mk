# Unit layouts on ASAP7 at 480 MHz and their sign-off check

PNR_LAYOUTS ?= window_sum paired polar nco_rotate x1_rotate arg norm slicer \
	ingress freq_tracker unwrap slip regs eq_filter_bin
PNR_JOBS ?= 2
PNR_CORES ?= 3
PNR_WORK = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/pnr/config.mk)

.PHONY: pnr pnr-layouts $(addprefix pnr-,$(PNR_LAYOUTS))

# Every layout is attempted before the check, which fails on any layout that
# did not finish because its reports are missing.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	status=0; $(MAKE) -k -j$(PNR_JOBS) pnr-layouts || status=1; \
		scripts/pnr_check.py $(PNR_WORK) $(PNR_LAYOUTS) && exit $$status

pnr-layouts: $(addprefix pnr-,$(PNR_LAYOUTS))

# Yosys's abc can hang when TERM is unset or dumb, so TERM is set here.
$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%:
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp TERM=xterm $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_WORK) PNR_DESIGN=$* \
		NUM_CORES=$(PNR_CORES) finish >$(PNR_WORK)/$*.out 2>&1
