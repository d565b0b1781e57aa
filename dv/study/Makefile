ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/study
SET ?= chosen
SEEDS ?= 3
JOBS ?= 4
BUILDS ?= 3
GROUPS ?=
CACHE ?=

SRCS := $(ROOT)/dv/study/study.cpp $(ROOT)/dv/study/tic_model_spectral.cpp $(ROOT)/dv/tb/adc_model.cpp
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -pthread -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/dv/study

.PHONY: all run
all: $(BUILD_DIR)/study

$(BUILD_DIR)/study: $(SRCS) $(ROOT)/dv/study/tic_model_spectral.h
	mkdir -p $(BUILD_DIR)
	g++ $(CXXFLAGS) -o $@ $(SRCS)

# CACHE names a folder that keeps the converter codes of each case between runs
run: $(BUILD_DIR)/study
	$(if $(CACHE),mkdir -p $(CACHE) &&) STUDY_CACHE=$(CACHE) $(BUILD_DIR)/study $(SET) $(SEEDS) $(JOBS) $(BUILDS) "$(GROUPS)"

# joint solve of coupled modes; JOINT is shared, near, odd, two, hold, noise, cost or step, and
# JOINT_ARGS replaces SET, SEEDS, JOBS and KL for cost and step
JOINT ?= shared
JOINT_ARGS ?=
KL ?= 0
JOINT_SRCS := $(ROOT)/dv/study/joint_study.cpp $(ROOT)/dv/study/joint_loop.cpp \
  $(ROOT)/dv/study/tic_model_spectral.cpp $(ROOT)/dv/tb/adc_model.cpp

.PHONY: joint
joint: $(BUILD_DIR)/joint_study
	$(BUILD_DIR)/joint_study $(JOINT) $(if $(JOINT_ARGS),$(JOINT_ARGS),$(SET) $(SEEDS) $(JOBS) $(KL))

$(BUILD_DIR)/joint_study: $(JOINT_SRCS) $(ROOT)/dv/study/joint_loop.h $(ROOT)/dv/study/tic_model_spectral.h
	mkdir -p $(BUILD_DIR)
	g++ $(CXXFLAGS) -o $@ $(JOINT_SRCS)
