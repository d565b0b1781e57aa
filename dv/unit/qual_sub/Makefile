UNIT := qual_sub

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 16

RTL := rtl/tic_pkg.sv rtl/tic_qual_sub.sv

# the sub-block sums are read from the accumulator registers, so the build is public
VERILATOR_FLAGS := -Wno-UNUSEDPARAM --public-flat-rw

PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/unit -DNUM_CH=$*

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
