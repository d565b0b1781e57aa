SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

CFG ?= default
SEED ?= 1
TEST ?=
JOBS ?= 3
SHARDS ?= 1
COVERAGE ?= 0
RTL_F ?= rtl/tic_eq.f
PYTHON ?= python3

ifeq ($(CFG),default)
  NUM_CH := 8
  IN_W := 16
  EQ_SHAPES := 3
  BASIS_TAPS := 15
  CFG_ID := 0
else ifeq ($(CFG),small)
  NUM_CH := 4
  IN_W := 10
  EQ_SHAPES := 2
  BASIS_TAPS := 7
  CFG_ID := 1
else ifeq ($(CFG),large)
  NUM_CH := 16
  IN_W := 16
  EQ_SHAPES := 3
  BASIS_TAPS := 23
  CFG_ID := 2
else
  $(error unknown CFG $(CFG), use default, small or large)
endif

BUILD_NAME := $(CFG)
ifeq ($(COVERAGE),1)
  BUILD_NAME := $(BUILD_NAME)_cov
endif
BUILD_DIR ?= $(ROOT)/build/dv/eq/$(BUILD_NAME)

SIM := $(BUILD_DIR)/tic_eq_sim
OBJ := $(BUILD_DIR)/rtl
SPEC_H := $(BUILD_DIR)/gen/eq_spec_regs.h
CPP_SRCS := $(sort $(wildcard $(ROOT)/dv/eq/tb/*.cpp $(ROOT)/dv/eq/model/*.cpp \
  $(ROOT)/dv/eq/tests/*.cpp))
ifeq ($(COVERAGE),1)
  CPP_SRCS += $(ROOT)/dv/eq/cover/tic_eq_cover_write.cpp
endif
CPP_OBJS := $(patsubst $(ROOT)/dv/eq/%.cpp,$(BUILD_DIR)/cpp/%.o,$(CPP_SRCS))
VROOT := $(shell verilator --getenv VERILATOR_ROOT)

# the rtl is verilated and compiled into a library of its own, so a change of
# the testbench recompiles only the testbench
VFLAGS := --cc --build -j $(JOBS) --top-module tic_eq_top
# an elaboration check of the rtl must stop the build even though lint warnings do not
VFLAGS += --assert -Wall -Wno-fatal -Werror-USERERROR --x-assign unique --x-initial unique
VFLAGS += -GNUM_CH=$(NUM_CH) -GIN_W=$(IN_W) -GEQ_SHAPES=$(EQ_SHAPES) -GBASIS_TAPS=$(BASIS_TAPS)
VFLAGS += --Mdir $(OBJ)
VFLAGS += -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"
ifeq ($(COVERAGE),1)
  VFLAGS += --coverage-line --coverage-user -f dv/eq/cover/tic_eq_cover.f
endif

CXXFLAGS := -std=c++17 -O2 -MMD -faligned-new -I$(OBJ) -I$(VROOT)/include -I$(VROOT)/include/vltstd
CXXFLAGS += -I$(ROOT)/dv/eq/tb -I$(ROOT)/dv/eq/model -I$(ROOT)/include -I$(BUILD_DIR)/gen
CXXFLAGS += -DVERILATOR=1 -DVM_COVERAGE=$(COVERAGE) -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0
CXXFLAGS += -DEQ_NUM_CH=$(NUM_CH) -DEQ_IN_W=$(IN_W) -DEQ_SHAPES_N=$(EQ_SHAPES)
CXXFLAGS += -DEQ_BASIS_TAPS=$(BASIS_TAPS) -DEQ_CFG_ID=$(CFG_ID)

RUN_ARGS := --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
ifneq ($(TEST),)
  RUN_ARGS += --test $(TEST)
endif

.PHONY: all rtl build spec run list clean

all: run

# the register table of the interface specification, restated as C++; a
# table that cannot be parsed becomes a header that fails its test
spec:
	@mkdir -p $(BUILD_DIR)/gen
	@$(PYTHON) $(ROOT)/dv/eq/tests/reg_table.py $(ROOT)/doc/eq_interface.rst $(SPEC_H)

rtl:
	@mkdir -p $(BUILD_DIR)
	cd $(ROOT) && verilator $(VFLAGS) -f $(RTL_F) > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; exit 1; }
	@echo "verilator log: $(BUILD_DIR)/build.log"

$(BUILD_DIR)/cpp/%.o: $(ROOT)/dv/eq/%.cpp
	@mkdir -p $(dir $@)
	@$(CXX) $(CXXFLAGS) -c $< -o $@

$(SIM): $(CPP_OBJS) $(OBJ)/libVtic_eq_top.a
	@$(CXX) -o $@ $(CPP_OBJS) $(OBJ)/libVtic_eq_top.a $(OBJ)/libverilated.a -pthread -latomic

build: rtl spec
	@$(MAKE) --no-print-directory $(SIM)

-include $(CPP_OBJS:.o=.d)

# a shard that stops early, on an assertion or a crash, leaves no result line
# and counts as a failure
RESULT_LINE := ^[0-9]+ passed, [0-9]+ failed$$

run: build
	@rm -f $(BUILD_DIR)/run.*.log $(BUILD_DIR)/coverage.dat.part.*
	@pids=(); \
	for ((k = 0; k < $(SHARDS); k++)); do \
	  $(if $(filter 1,$(COVERAGE)),TIC_EQ_COVERAGE=$(BUILD_DIR)/coverage.dat.part) $(SIM) $(RUN_ARGS) --shard $$k/$(SHARDS) > $(BUILD_DIR)/run.$$k.log 2>&1 & pids+=($$!); \
	done; \
	status=0; \
	for ((k = 0; k < $(SHARDS); k++)); do \
	  wait $${pids[$$k]} || status=1; \
	  grep -v -E '$(RESULT_LINE)' $(BUILD_DIR)/run.$$k.log; \
	  grep -q -E '$(RESULT_LINE)' $(BUILD_DIR)/run.$$k.log || echo "FAIL shard $$k: no result line"; \
	done > $(BUILD_DIR)/run.log; \
	cat $(BUILD_DIR)/run.log; \
	counts=$$(cat $(BUILD_DIR)/run.*.log | grep -E '$(RESULT_LINE)' || true); \
	passed=$$(awk '{s += $$1} END {print s + 0}' <<<"$$counts"); \
	failed=$$(awk '{s += $$3} END {print s + 0}' <<<"$$counts"); \
	failed=$$((failed + $$(grep -c '^FAIL shard' $(BUILD_DIR)/run.log || true))); \
	if ((passed == 0 || failed != 0)); then status=1; fi; \
	$(if $(filter 1,$(COVERAGE)),verilator_coverage -write $(BUILD_DIR)/coverage.dat \
	  $(BUILD_DIR)/coverage.dat.part.* || status=1; rm -f $(BUILD_DIR)/coverage.dat.part.*;) \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

list: build
	$(SIM) --list

clean:
	rm -rf $(BUILD_DIR)
