UNIT := est_ctrl

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 15
JOBS := 2

# completion instant of a block in word slots after its capture start
COMPLETE_SLOTS ?= 2112

RTL := rtl/tic_pkg.sv rtl/tic_est_ctrl_sums.sv rtl/tic_est_ctrl.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$* -GCOMPLETE_SLOTS=$(COMPLETE_SLOTS)
BENCH_FLAGS = -I$(ROOT)/dv/unit -DNUM_CH=$* -DCOMPLETE_SLOTS=$(COMPLETE_SLOTS)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
