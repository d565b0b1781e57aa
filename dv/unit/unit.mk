SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/$(UNIT)
RTL_DIR ?= $(ROOT)
SEED ?= 1
JOBS ?= 8
.DEFAULT_GOAL := test

param = $(word $(1),$(subst -, ,$*))

.PHONY: test build clean

build: $(addprefix build-,$(SETS))

build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(RTL_DIR) && verilator --cc --exe --build -j $(JOBS) --top-module tic_$(UNIT) \
	  --assert -Wall $(VERILATOR_FLAGS) --x-assign unique --x-initial unique \
	  $(PARAM_FLAGS) $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_$(UNIT) \
	  -CFLAGS "-std=c++17 -O2 $(BENCH_FLAGS)" \
	  $(ROOT)/dv/unit/$(UNIT)/tb_$(UNIT).cpp $(BENCH_SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

# benches that print one PASS or FAIL line per case and END when they finish
ifdef CASES_PER_SET

test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	if [ $$((p + f)) -ne $$(( $(words $(SETS)) * $(CASES_PER_SET) )) ]; then \
	  echo "FAIL $(UNIT)_case_count: $$((p + f)) results"; f=$$((f + 1)); \
	fi; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

# a run that stops early, on an assertion or a crash, leaves no END line and fails
run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_$(UNIT) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$*/raw.log 2>&1; \
	  cat $(BUILD_DIR)/$*/raw.log; \
	  grep -v '^END ' $(BUILD_DIR)/$*/raw.log > $(BUILD_DIR)/$*/run.log || true; \
	  grep -q '^END ' $(BUILD_DIR)/$*/raw.log \
	    || echo "FAIL $(UNIT)_run_$*: simulation stopped early" | tee -a $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL $(UNIT)_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi

endif

clean:
	rm -rf $(BUILD_DIR)
