UNIT := loop_solve

# NUM_CH of the three builds
SETS := 4 8 16
CASES_PER_SET := 12

TABLES ?= rtl/tic_est_tables_pkg.sv
RTL := rtl/tic_pkg.sv $(TABLES) rtl/tic_loop_recip.sv rtl/tic_loop_solve_mul.sv \
  rtl/tic_loop_solve.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$*
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_spectral.cpp
JOBS := 2

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
