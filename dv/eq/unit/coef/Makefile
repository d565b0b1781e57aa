SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD_DIR ?= $(ROOT)/build/eq_unit_coef
SEED ?= 1
JOBS ?= 3
.DEFAULT_GOAL := test

# NUM_CH-EQ_SHAPES of the three builds
SETS := 8-3 4-2 16-3
CASES_PER_SET := 11

param = $(word $(1),$(subst -, ,$*))

RTL := rtl/tic_eq_pkg.sv rtl/tic_eq_coef.sv formal/tic_fv_eq_swap_coef.sv dv/eq/unit/coef/tb_eq_coef_bind.sv

.PHONY: test build clean

build: $(addprefix build-,$(SETS))

build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(ROOT) && verilator --cc --exe --build -j $(JOBS) --top-module tic_eq_coef \
	  --assert -Wall -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
	  -GNUM_CH=$(call param,1) -GEQ_SHAPES=$(call param,2) $(RTL) \
	  --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_eq_coef \
	  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/unit -DNUM_CH=$(call param,1) -DEQ_SHAPES=$(call param,2)" \
	  $(ROOT)/dv/eq/unit/coef/tb_eq_coef.cpp > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

# every set must print CASES_PER_SET results and END, a run that stops early fails
test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	if [ $$((p + f)) -ne $$(( $(words $(SETS)) * $(CASES_PER_SET) )) ]; then \
	  echo "FAIL eq_coef_case_count: $$((p + f)) results"; f=$$((f + 1)); \
	fi; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_eq_coef +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$*/raw.log 2>&1; \
	  cat $(BUILD_DIR)/$*/raw.log; \
	  grep -v '^END ' $(BUILD_DIR)/$*/raw.log > $(BUILD_DIR)/$*/run.log || true; \
	  grep -q '^END ' $(BUILD_DIR)/$*/raw.log \
	    || echo "FAIL eq_coef_run_$*: simulation stopped early" | tee -a $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL eq_coef_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi

clean:
	rm -rf $(BUILD_DIR)
