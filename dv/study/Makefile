ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/study
SET ?= compare
SEEDS ?= 1
JOBS ?= 3
BUILDS ?= 4
GROUPS ?=
MODEL ?=

SRCS := $(ROOT)/dv/study/study.cpp $(ROOT)/dv/study/tic_model_whiten.cpp $(ROOT)/dv/tb/adc_model.cpp
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -pthread -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/dv/study

.PHONY: all run sens
all: $(BUILD_DIR)/study

$(BUILD_DIR)/study: $(SRCS) $(ROOT)/dv/study/tic_model_whiten.h
	mkdir -p $(BUILD_DIR)
	g++ $(CXXFLAGS) -o $@ $(SRCS)

run: $(BUILD_DIR)/study
	$(BUILD_DIR)/study $(SET) $(SEEDS) $(JOBS) $(BUILDS) $(GROUPS)

sens: $(BUILD_DIR)/study
	$(BUILD_DIR)/study sens $(MODEL)
