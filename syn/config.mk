export PLATFORM = asap7
export DESIGN_NAME ?= tic_top
export DESIGN_NICKNAME ?= tic_top

TIC_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
TIC_ROOT := $(abspath $(TIC_SYN_DIR)/..)

TIC_FILE_LIST ?= rtl/tic.f
export VERILOG_FILES = $(addprefix $(TIC_ROOT)/,$(shell grep -v '^\s*$$' $(TIC_ROOT)/$(TIC_FILE_LIST)))
export SDC_FILE = $(TIC_SYN_DIR)/constraint.sdc

SYN_NUM_CH ?= 8
SYN_DATA_W ?= 12
SYN_DIFF_TAPS ?= 15
export VERILOG_TOP_PARAMS = NUM_CH $(SYN_NUM_CH) DATA_W $(SYN_DATA_W) DIFF_TAPS $(SYN_DIFF_TAPS)

export SYNTH_HDL_FRONTEND = slang
# resource sharing merged exclusive shifters of tic_loop under the wrong select, so
# that netlist disagreed with its RTL on the skew path, and it stays off. The flow's
# hierarchical mode runs a first pass without SYNTH_ARGS, so the units are kept by
# name in a flat run instead.
export SYNTH_ARGS = -noabc -noshare
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES = tic_coef$$tic_top.u_coef tic_ingest$$tic_top.u_ingest \
  tic_diff$$tic_top.u_diff tic_stats$$tic_top.u_stats tic_qual$$tic_top.u_qual \
  tic_qual_sub$$tic_top.u_qual.u_sub tic_loop$$tic_top.u_loop tic_regs$$tic_top.u_regs \
  tic_est_ctrl$$tic_top.u_stats.u_est_ctrl tic_est_fft$$tic_top.u_stats.u_est_fft \
  tic_est_xspec$$tic_top.u_stats.u_est_xspec tic_est_weight$$tic_top.u_stats.u_est_weight
export ADDER_MAP_FILE :=

# The FFT's window table (512 x 15) and twiddle tables (256 x 17) are constant
# ROMs mapped to logic, and they pass the flow's RAM size check only with this
# limit.
export SYNTH_MEMORY_MAX_BITS = 8192

# RAM macros of the spectral estimator
TIC_MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach m,$(TIC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(TIC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
