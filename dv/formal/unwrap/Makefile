# Formal proof of the parallel unwrapper
SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/formal_unwrap
export TMPDIR ?= /tmp

.PHONY: formal clean

formal:
	@mkdir -p $(BUILD_DIR)
	@if sby -f -d $(BUILD_DIR)/unwrap unwrap.sby >$(BUILD_DIR)/sby.out 2>&1 \
	    && [ "$$(cat $(BUILD_DIR)/unwrap/status 2>/dev/null | cut -d' ' -f1)" = PASS ]; then \
	  grep -E "summary|DONE" $(BUILD_DIR)/sby.out; \
	  echo "PASS: unwrap_prove"; \
	  echo "unwrap_formal: 1 passed, 0 failed"; \
	else \
	  tail -n 20 $(BUILD_DIR)/sby.out; \
	  echo "FAIL: unwrap_prove"; \
	  echo "unwrap_formal: 0 passed, 1 failed"; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD_DIR)
