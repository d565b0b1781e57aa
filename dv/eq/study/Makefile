ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/eq-study
# the generated basis header; another folder can be named while the tree has none
BASIS_DIR ?= $(ROOT)/dv/eq/model
SET ?= chosen
SEEDS ?= 3
JOBS ?= 3
BUILDS ?= all
GROUPS ?=
CACHE ?= $(BUILD_DIR)/cache

SRCS := $(ROOT)/dv/eq/study/eq_study.cpp $(ROOT)/dv/eq/study/eq_model.cpp $(ROOT)/dv/tb/adc_model.cpp
HDRS := $(ROOT)/dv/eq/study/eq_model.h $(ROOT)/dv/tb/adc_model.h
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -pthread -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(BASIS_DIR) -I$(ROOT)/dv/eq/study

.PHONY: all run
all: $(BUILD_DIR)/eq_study

$(BUILD_DIR)/eq_study: $(SRCS) $(HDRS)
	@test -f $(BASIS_DIR)/tic_eq_basis_coef.h || { echo "eq-study: no tic_eq_basis_coef.h in $(BASIS_DIR), run scripts/gen_eq_basis.py"; exit 1; }
	mkdir -p $(BUILD_DIR)
	g++ $(CXXFLAGS) -o $@ $(SRCS)

# CACHE keeps the converter codes of every capture of a case between runs
run: $(BUILD_DIR)/eq_study
	mkdir -p $(CACHE)
	STUDY_CACHE=$(CACHE) $(BUILD_DIR)/eq_study $(SET) $(SEEDS) $(JOBS) $(BUILDS) "$(GROUPS)"
