SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/qual_sub
SEED ?= 1
JOBS ?= 8

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 8

RTL := rtl/tic_pkg.sv rtl/tic_qual_sub.sv
RTL_DIR ?= $(ROOT)

.PHONY: test build clean

test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	if [ $$((p + f)) -ne $$(( $(words $(SETS)) * $(CASES_PER_SET) )) ]; then \
	  echo "FAIL qual_sub_case_count: $$((p + f)) results"; f=$$((f + 1)); \
	fi; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

build: $(addprefix build-,$(SETS))

# the sub-block sums are read from the accumulator registers, so the build is public
build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(RTL_DIR) && verilator --cc --exe --build -j $(JOBS) --top-module tic_qual_sub \
	  --assert -Wall -Wno-UNUSEDPARAM --x-assign unique --x-initial unique --public-flat-rw \
	  -GNUM_CH=$* $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_qual_sub \
	  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/unit -DNUM_CH=$*" \
	  $(ROOT)/dv/unit/qual_sub/tb_qual_sub.cpp > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

# a run that stops early, on an assertion or a crash, leaves no END line and fails
run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_qual_sub +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$*/raw.log 2>&1; \
	  cat $(BUILD_DIR)/$*/raw.log; \
	  grep -v '^END ' $(BUILD_DIR)/$*/raw.log > $(BUILD_DIR)/$*/run.log || true; \
	  grep -q '^END ' $(BUILD_DIR)/$*/raw.log \
	    || echo "FAIL qual_sub_run_$*: simulation stopped early" | tee -a $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL qual_sub_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi

clean:
	rm -rf $(BUILD_DIR)
