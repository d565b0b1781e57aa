UNIT := loop
BUILD_DIR ?= $(ROOT)/build/loop_epoch

# NUM_CH of the three builds
SETS := 4 8 16
CASES_PER_SET := 3

RTL := -f rtl/tic.f
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$*
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_est.cpp $(ROOT)/dv/model/tic_model_spectral.cpp
JOBS := 2

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk

# the epoch bench of tic_loop, beside the window bench in dv/unit/loop
build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(RTL_DIR) && verilator --cc --exe --build -j $(JOBS) --top-module tic_loop \
	  --assert -Wall $(VERILATOR_FLAGS) --x-assign unique --x-initial unique \
	  $(PARAM_FLAGS) $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_loop \
	  -CFLAGS "-std=c++17 -O2 $(BENCH_FLAGS)" \
	  $(ROOT)/dv/unit/loop_epoch/tb_loop_epoch.cpp $(BENCH_SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }
