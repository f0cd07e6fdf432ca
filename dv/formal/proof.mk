# Runs every task of one proof's sby file and prints one line per task and a
# closing count. Undecided, timed-out and crashed tasks count as failed.
SHELL := /bin/bash
export TMPDIR ?= /tmp

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/formal_$(PROOF)
SBY_FILE ?= $(PROOF).sby
TASKS ?=

.PHONY: formal clean

formal:
	@mkdir -p $(BUILD_DIR)
	@passed=0; failed=0; \
	for task in $(if $(TASKS),$(TASKS),prove); do \
	  name=$(PROOF)_$$task; \
	  work=$(BUILD_DIR)/$$task; \
	  start=$$(date +%s); \
	  sby -f -d $$work $(SBY_FILE) $(if $(TASKS),$$task) >$(BUILD_DIR)/$$task.out 2>&1; \
	  status=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ "$$status" = PASS ]; then \
	    echo "PASS: $$name ($$seconds s)"; \
	    passed=$$((passed + 1)); \
	  else \
	    tail -n 20 $(BUILD_DIR)/$$task.out; \
	    echo "FAIL: $$name, status $${status:-none} ($$seconds s)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$(PROOF)_formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
