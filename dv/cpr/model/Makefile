REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_DIR)/build/model
MODEL_DIR := $(REPO_DIR)/dv/cpr/model

CXX ?= g++
CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra -Werror
SVDPI_DIR ?= $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

SOURCES := $(MODEL_DIR)/lth_model.cpp $(MODEL_DIR)/test_model.cpp
HEADERS := $(MODEL_DIR)/lth_model.h
STEP_RATE_SOURCES := $(MODEL_DIR)/lth_model.cpp $(MODEL_DIR)/step_rate.cpp

.PHONY: all test dpi step-rate clean

all: $(BUILD_DIR)/test_model $(BUILD_DIR)/lth_model_dpi.o

$(BUILD_DIR)/test_model: $(SOURCES) $(HEADERS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -o $@ $(SOURCES)

# The wrappers are compiled here only to keep them warning-free; the testbench links its own copy
$(BUILD_DIR)/lth_model_dpi.o: $(MODEL_DIR)/lth_model_dpi.cpp $(HEADERS)
	@mkdir -p $(BUILD_DIR)
	@test -f $(SVDPI_DIR)/svdpi.h || { echo "svdpi.h not found in $(SVDPI_DIR)"; exit 1; }
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -I$(SVDPI_DIR) -c -o $@ $<

dpi: $(BUILD_DIR)/lth_model_dpi.o

test: $(BUILD_DIR)/test_model $(BUILD_DIR)/lth_model_dpi.o
	$(BUILD_DIR)/test_model

$(BUILD_DIR)/step_rate: $(STEP_RATE_SOURCES) $(HEADERS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -o $@ $(STEP_RATE_SOURCES)

step-rate: $(BUILD_DIR)/step_rate

clean:
	rm -rf $(BUILD_DIR)/test_model $(BUILD_DIR)/lth_model_dpi.o $(BUILD_DIR)/step_rate
