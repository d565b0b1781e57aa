UNIT := eq_solve

# NUM_CH and EQ_SHAPES of the three builds
SETS := 8-3 4-2 16-3
CASES_PER_SET := 14

RTL := rtl/tic_eq_pkg.sv rtl/tic_loop_recip.sv rtl/tic_eq_solve_mul.sv \
  rtl/tic_eq_solve_update.sv rtl/tic_eq_solve_norm.sv rtl/tic_eq_solve_mac.sv rtl/tic_eq_solve.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$(call param,1) -GEQ_SHAPES=$(call param,2)
BENCH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BENCH_FLAGS = -I$(BENCH_DIR) -I$(ROOT)/dv/unit -I$(ROOT)/dv/eq/model -DNUM_CH=$(call param,1) \
  -DEQ_SHAPES=$(call param,2)
JOBS := 3
BENCH_SOURCES = $(ROOT)/dv/eq/model/tic_eq_solve_model.cpp $(ROOT)/dv/eq/model/tic_eq_model.cpp

include $(BENCH_DIR)/../../../unit/unit.mk

# the bench lives beside the equalizer's other benches, so its build names its own source
build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(RTL_DIR) && verilator --cc --exe --build -j $(JOBS) --top-module tic_$(UNIT) \
	  --assert -Wall $(VERILATOR_FLAGS) --x-assign unique --x-initial unique \
	  $(PARAM_FLAGS) $(RTL) --Mdir $(BUILD_DIR)/$*/obj -o $(BUILD_DIR)/$*/tb_$(UNIT) \
	  -CFLAGS "-std=c++17 -O2 $(BENCH_FLAGS)" \
	  $(BENCH_DIR)/tb_$(UNIT).cpp $(BENCH_SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }
