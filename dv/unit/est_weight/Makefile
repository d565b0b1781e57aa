UNIT := est_weight
JOBS ?= 2

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 13

RTL ?= rtl/tic_pkg.sv rtl/tic_est_tables_pkg.sv rtl/tic_ram_sp.sv rtl/tic_est_weight.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/unit -I$(ROOT)/dv/model -DNUM_CH=$*
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_spectral.cpp

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
