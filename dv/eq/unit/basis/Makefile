SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/eq_basis
RTL_DIR ?= $(ROOT)
SEED ?= 1
JOBS ?= 3
.DEFAULT_GOAL := test

# NUM_CH-IN_W-EQ_SHAPES-BASIS_TAPS of the three builds
SETS := 8-16-3-15 4-10-2-7 16-16-3-23
CASES_PER_SET := 9

param = $(word $(1),$(subst -, ,$*))

RTL := rtl/tic_eq_pkg.sv rtl/tic_eq_basis_pkg.sv rtl/tic_eq_in.sv rtl/tic_eq_basis_fir.sv \
  rtl/tic_eq_basis.sv rtl/tic_eq_apply.sv $(ROOT)/dv/eq/unit/basis/tic_eq_chain.sv

PARAM_FLAGS = -GNUM_CH=$(call param,1) -GIN_W=$(call param,2) -GEQ_SHAPES=$(call param,3) \
  -GBASIS_TAPS=$(call param,4)
BENCH_FLAGS = -I$(ROOT)/dv/eq/model -I$(ROOT)/dv/unit -DNUM_CH=$(call param,1) \
  -DIN_W=$(call param,2) -DEQ_SHAPES=$(call param,3) -DBASIS_TAPS=$(call param,4)

.PHONY: test build clean

build: $(addprefix build-,$(SETS))

# the package constants that these units leave unused are linted with the whole block
build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(RTL_DIR) && verilator --cc --exe --build -j $(JOBS) --top-module tic_eq_chain \
	  --assert -Wall -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
	  $(PARAM_FLAGS) $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_eq_chain \
	  -CFLAGS "-std=c++17 -O2 $(BENCH_FLAGS)" \
	  $(ROOT)/dv/eq/unit/basis/tb_eq_chain.cpp > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	if [ $$((p + f)) -ne $$(( $(words $(SETS)) * $(CASES_PER_SET) )) ]; then \
	  echo "FAIL eq_basis_case_count: $$((p + f)) results"; f=$$((f + 1)); \
	fi; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

# a run that stops early, on an assertion or a crash, leaves no END line and fails
run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_eq_chain +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$*/raw.log 2>&1; \
	  cat $(BUILD_DIR)/$*/raw.log; \
	  grep -v '^END ' $(BUILD_DIR)/$*/raw.log > $(BUILD_DIR)/$*/run.log || true; \
	  grep -q '^END ' $(BUILD_DIR)/$*/raw.log \
	    || echo "FAIL eq_basis_run_$*: simulation stopped early" | tee -a $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL eq_basis_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi

clean:
	rm -rf $(BUILD_DIR)
