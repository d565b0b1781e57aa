UNIT := est_xspec

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 13
JOBS := 2

RTL := rtl/tic_pkg.sv rtl/tic_ram_sp.sv rtl/tic_est_xspec_lane.sv rtl/tic_est_xspec.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$*
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_spectral.cpp

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
