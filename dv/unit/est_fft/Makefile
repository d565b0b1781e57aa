UNIT := est_fft
JOBS := 2

# one build, the transform has no parameters
SETS := base
CASES_PER_SET := 16

RTL := rtl/tic_pkg.sv rtl/tic_est_tables_pkg.sv rtl/tic_ram_sp.sv rtl/tic_est_fft_cap.sv \
  rtl/tic_est_fft_bfly.sv rtl/tic_est_fft.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_spectral.cpp

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
