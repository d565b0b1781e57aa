SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

CFG ?= default
SEED ?= 1
TEST ?=
PERF ?= 0
COVERAGE ?= 0
JOBS ?= 8
SHARDS ?= 1
RTL_F ?= rtl/tic.f

ifeq ($(CFG),default)
  NUM_CH := 8
  DATA_W := 12
  DIFF_TAPS := 15
  CFG_ID := 0
else ifeq ($(CFG),small)
  NUM_CH := 4
  DATA_W := 10
  DIFF_TAPS := 7
  CFG_ID := 1
else ifeq ($(CFG),large)
  NUM_CH := 16
  DATA_W := 14
  DIFF_TAPS := 23
  CFG_ID := 2
else ifeq ($(CFG),custom)
  ifeq ($(and $(NUM_CH),$(DATA_W),$(DIFF_TAPS)),)
    $(error CFG=custom needs NUM_CH, DATA_W and DIFF_TAPS)
  endif
  CFG_ID := 3
else
  $(error unknown CFG $(CFG), use default, small, large or custom)
endif

BUILD_NAME := $(CFG)
ifeq ($(CFG),custom)
  BUILD_NAME := custom_$(NUM_CH)_$(DATA_W)_$(DIFF_TAPS)
endif
ifeq ($(COVERAGE),1)
  BUILD_NAME := $(BUILD_NAME)_cov
endif
BUILD_DIR ?= $(ROOT)/build/dv/$(BUILD_NAME)

SIM := $(BUILD_DIR)/tic_sim
CPP_SRCS := $(sort $(wildcard $(ROOT)/dv/tb/*.cpp $(ROOT)/dv/model/*.cpp $(ROOT)/dv/tests/*.cpp))

VFLAGS := --cc --exe --build -j $(JOBS) --top-module tic_top
VFLAGS += --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
VFLAGS += --output-split 20000 --output-split-cfuncs 2000
VFLAGS += -GNUM_CH=$(NUM_CH) -GDATA_W=$(DATA_W) -GDIFF_TAPS=$(DIFF_TAPS)
VFLAGS += --Mdir $(BUILD_DIR)/obj -o $(SIM)
VFLAGS += -CFLAGS "-std=c++17 -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/include"
VFLAGS += -CFLAGS "-DTIC_NUM_CH=$(NUM_CH) -DTIC_DATA_W=$(DATA_W) -DTIC_DIFF_TAPS=$(DIFF_TAPS) -DTIC_CFG_ID=$(CFG_ID)"
# mutant copies build with a lighter optimisation level (OPT=-O1)
OPT ?=
ifeq ($(OPT),)
  VFLAGS += -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"
else
  VFLAGS += -MAKEFLAGS "OPT_FAST=$(OPT) OPT_SLOW=$(OPT) OPT_GLOBAL=$(OPT)"
endif
ifeq ($(COVERAGE),1)
  VFLAGS += --coverage-line --coverage-user -f dv/cover/tic_cover.f
endif

RUN_ARGS := --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
ifneq ($(TEST),)
  RUN_ARGS += --test $(TEST)
endif
ifeq ($(PERF),1)
  RUN_ARGS += --perf
endif

.PHONY: all build run list clean

all: run

build:
	@mkdir -p $(BUILD_DIR)
	cd $(ROOT) && verilator $(VFLAGS) -f $(RTL_F) $(CPP_SRCS) > $(BUILD_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD_DIR)/build.log; exit 1; }
	@echo "verilator warnings: $$(grep -c '^%Warning' $(BUILD_DIR)/build.log || true) (see $(BUILD_DIR)/build.log)"

# SHARDS processes share the selected tests, and the last line adds up their counts
RESULT_LINE := ^[0-9]+ passed, [0-9]+ failed$$

run: build
	@rm -f $(BUILD_DIR)/coverage.dat.part.* $(BUILD_DIR)/run.*.log
	@pids=(); \
	for ((k = 0; k < $(SHARDS); k++)); do \
	  $(SIM) $(RUN_ARGS) --shard $$k/$(SHARDS) \
	    $(if $(filter 1,$(COVERAGE)),--coverage $(BUILD_DIR)/coverage.dat.part.s$$k) \
	    > $(BUILD_DIR)/run.$$k.log 2>&1 & pids+=($$!); \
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
