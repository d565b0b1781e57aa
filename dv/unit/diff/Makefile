UNIT := diff

# NUM_CH-DIFF_TAPS of the three builds
SETS := 8-15 4-7 16-23
CASES_PER_SET := 7

RTL := rtl/tic_pkg.sv rtl/tic_diff_coef_pkg.sv rtl/tic_diff.sv

# the package constants that this unit leaves unused are linted with the whole block
VERILATOR_FLAGS := -Wno-UNUSEDPARAM

PARAM_FLAGS = -GNUM_CH=$(call param,1) -GDIFF_TAPS=$(call param,2)
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$(call param,1) -DDIFF_TAPS=$(call param,2)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
