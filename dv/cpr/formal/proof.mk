# Runs every task of one proof's sby file and prints one line per task and a
# closing count. Undecided, timed-out and crashed tasks count as failed.
SHELL := /bin/bash
export TMPDIR ?= /tmp

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/formal_$(PROOF)
SBY_FILE ?= $(PROOF).sby
TASKS ?=
# A task still running after this many seconds is stopped and fails
PROOF_TIMEOUT ?= 1800

.PHONY: formal clean

# Tasks run side by side, each writing its verdict line, and the count is
# taken once all have ended.
formal:
	@mkdir -p $(BUILD_DIR)
	@for task in $(if $(TASKS),$(TASKS),prove); do \
	  ( name=$(PROOF)_$$task; \
	    work=$(BUILD_DIR)/$$task; \
	    rm -f $(BUILD_DIR)/$$task.verdict; \
	    start=$$(date +%s); \
	    timeout $(PROOF_TIMEOUT) sby -f -d $$work $(SBY_FILE) $(if $(TASKS),$$task) >$(BUILD_DIR)/$$task.out 2>&1; \
	    status=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	    seconds=$$(( $$(date +%s) - start )); \
	    if [ "$$status" = PASS ]; then \
	      echo "PASS: $$name ($$seconds s)" >$(BUILD_DIR)/$$task.verdict; \
	    else \
	      { tail -n 20 $(BUILD_DIR)/$$task.out; \
	        echo "FAIL: $$name, status $${status:-none} ($$seconds s)"; } >$(BUILD_DIR)/$$task.verdict; \
	    fi ) & \
	done; \
	wait; \
	passed=0; failed=0; \
	for task in $(if $(TASKS),$(TASKS),prove); do \
	  if [ ! -s $(BUILD_DIR)/$$task.verdict ]; then \
	    echo "FAIL: $(PROOF)_$$task, no verdict"; \
	    failed=$$((failed + 1)); \
	  elif tail -n 1 $(BUILD_DIR)/$$task.verdict | grep -q '^PASS: '; then \
	    cat $(BUILD_DIR)/$$task.verdict; \
	    passed=$$((passed + 1)); \
	  else \
	    cat $(BUILD_DIR)/$$task.verdict; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$(PROOF)_formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
