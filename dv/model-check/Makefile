SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/model-check
SEED ?= 1
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

SOURCES := $(ROOT)/dv/model-check/test_spectral.cpp $(ROOT)/dv/model/tic_model_spectral.cpp \
  $(ROOT)/dv/model/tic_model_est.cpp
HEADERS := $(ROOT)/dv/model/tic_model_spectral.h $(ROOT)/dv/model/tic_model_est.h
BIN := $(BUILD_DIR)/test_spectral

.DEFAULT_GOAL := test
.PHONY: test build clean

build: $(BIN)

$(BIN): $(SOURCES) $(HEADERS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -I$(ROOT)/dv/model -DTIC_TABLES_PKG='"$(ROOT)/rtl/tic_est_tables_pkg.sv"' -o $@ $(SOURCES)

# a run that stops early leaves no END line and fails
test: $(BIN)
	@$(BIN) $(SEED) > $(BUILD_DIR)/run.log 2>&1; rc=$$?; cat $(BUILD_DIR)/run.log; \
	if ! grep -q '^END' $(BUILD_DIR)/run.log; then echo "0 passed, 1 failed"; exit 1; fi; \
	exit $$rc

clean:
	rm -rf $(BUILD_DIR)
