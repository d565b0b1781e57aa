SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/vloop/unit_loop
SEED ?= 1
JOBS ?= 8

# NUM_CH-DATA_W of the three builds
SETS := 8-12 4-10 16-14

param = $(word $(1),$(subst -, ,$*))

.PHONY: test build clean

test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD)/,$(addsuffix /run.log,$(SETS))) > $(BUILD)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD)/all.log || true); \
	for s in $(SETS); do \
	  grep -q ' passed, ' $(BUILD)/$$s/run.log || { echo "FAIL unit_$$s: no result line"; f=$$((f + 1)); }; \
	done; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

build: $(addprefix build-,$(SETS))

build-%:
	@mkdir -p $(BUILD)/$*
	cd $(ROOT) && verilator --cc --exe --build -j $(JOBS) --top-module tic_loop \
	  --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  -GNUM_CH=$(call param,1) -GDATA_W=$(call param,2) \
	  -y rtl -f rtl/tic.f --Mdir $(BUILD)/$*/obj -o $(BUILD)/$*/tb_loop \
	  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model -DTIC_NUM_CH=$(call param,1) -DTIC_DATA_W=$(call param,2)" \
	  dv/unit/loop/tb_loop.cpp dv/model/tic_model_est.cpp > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$*/build.log; exit 1; }

run-%:
	@mkdir -p $(BUILD)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD)/$*/tb_loop --seed $(SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD)/$*/run.log; \
	else \
	  echo "FAIL unit_build_$*: verilator build failed" | tee $(BUILD)/$*/run.log; \
	fi

clean:
	rm -rf $(BUILD)
