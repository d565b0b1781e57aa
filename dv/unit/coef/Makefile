UNIT := coef

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 11

RTL := rtl/tic_pkg.sv rtl/tic_coef.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/unit -DNUM_CH=$*

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
