SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/diff
SEED ?= 1
JOBS ?= 8

# NUM_CH-DIFF_TAPS of the three builds
SETS := 8-15 4-7 16-23
CASES_PER_SET := 7

RTL := rtl/tic_pkg.sv rtl/tic_diff_coef_pkg.sv rtl/tic_diff.sv
param = $(word $(1),$(subst -, ,$*))

.PHONY: test build clean

test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	if [ $$((p + f)) -ne $$(( $(words $(SETS)) * $(CASES_PER_SET) )) ]; then \
	  echo "FAIL diff_case_count: $$((p + f)) results"; f=$$((f + 1)); \
	fi; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

build: $(addprefix build-,$(SETS))

# the package constants that this unit leaves unused are linted with the whole block
build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(ROOT) && verilator --cc --exe --build -j $(JOBS) --top-module tic_diff \
	  --assert -Wall -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
	  -GNUM_CH=$(call param,1) -GDIFF_TAPS=$(call param,2) \
	  $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_diff \
	  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$(call param,1) -DDIFF_TAPS=$(call param,2)" \
	  dv/unit/diff/tb_diff.cpp > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

# a run that stops early, on an assertion or a crash, leaves no END line and fails
run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_diff +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$*/raw.log 2>&1; \
	  cat $(BUILD_DIR)/$*/raw.log; \
	  grep -v '^END ' $(BUILD_DIR)/$*/raw.log > $(BUILD_DIR)/$*/run.log || true; \
	  grep -q '^END ' $(BUILD_DIR)/$*/raw.log \
	    || echo "FAIL diff_run_$*: simulation stopped early" | tee -a $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL diff_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi

clean:
	rm -rf $(BUILD_DIR)
