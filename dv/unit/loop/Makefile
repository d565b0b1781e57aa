UNIT := loop
BUILD_DIR ?= $(ROOT)/build/vloop/unit_loop

# NUM_CH-DATA_W of the three builds
SETS := 8-12 4-10 16-14

RTL := -y rtl -f rtl/tic.f
VERILATOR_FLAGS := -Wno-fatal
PARAM_FLAGS = -GNUM_CH=$(call param,1) -GDATA_W=$(call param,2)
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DTIC_NUM_CH=$(call param,1) -DTIC_DATA_W=$(call param,2)
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_est.cpp $(ROOT)/dv/model/tic_model_spectral.cpp

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk

# the bench prints its own result line for each build
test: $(addprefix run-,$(SETS))
	@cat $(addprefix $(BUILD_DIR)/,$(addsuffix /run.log,$(SETS))) > $(BUILD_DIR)/all.log
	@p=$$(grep -c '^PASS ' $(BUILD_DIR)/all.log || true); \
	f=$$(grep -c '^FAIL ' $(BUILD_DIR)/all.log || true); \
	for s in $(SETS); do \
	  grep -q ' passed, ' $(BUILD_DIR)/$$s/run.log || { echo "FAIL unit_$$s: no result line"; f=$$((f + 1)); }; \
	done; \
	echo "$$p passed, $$f failed"; test $$f -eq 0 -a $$p -gt 0

run-%:
	@mkdir -p $(BUILD_DIR)/$*
	@if $(MAKE) --no-print-directory build-$*; then \
	  $(BUILD_DIR)/$*/tb_loop --seed $(SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD_DIR)/$*/run.log; \
	else \
	  echo "FAIL unit_build_$*: verilator build failed" | tee $(BUILD_DIR)/$*/run.log; \
	fi
