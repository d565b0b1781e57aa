SYN_UNIT ?= tic_ingest
SYN_PARAMS ?= 8-12-15

export DESIGN_NAME = $(SYN_UNIT)
export DESIGN_NICKNAME = $(SYN_UNIT)
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

TIC_SET := $(subst -, ,$(SYN_PARAMS))
TIC_NUM_CH := $(word 1,$(TIC_SET))
TIC_DATA_W := $(word 2,$(TIC_SET))
TIC_DIFF_TAPS := $(word 3,$(TIC_SET))
TIC_PARAMS_tic_coef = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_ingest = NUM_CH $(TIC_NUM_CH) DATA_W $(TIC_DATA_W)
TIC_PARAMS_tic_diff = NUM_CH $(TIC_NUM_CH) DIFF_TAPS $(TIC_DIFF_TAPS)
TIC_PARAMS_tic_stats = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_qual = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_loop = NUM_CH $(TIC_NUM_CH) DATA_W $(TIC_DATA_W)
TIC_PARAMS_tic_regs = NUM_CH $(TIC_NUM_CH) DATA_W $(TIC_DATA_W) DIFF_TAPS $(TIC_DIFF_TAPS)
TIC_PARAMS_tic_est_fft = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_est_weight = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_est_xspec = NUM_CH $(TIC_NUM_CH)
TIC_PARAMS_tic_est_ctrl = NUM_CH $(TIC_NUM_CH)
export VERILOG_TOP_PARAMS = $(TIC_PARAMS_$(SYN_UNIT))

export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES :=
export CORE_UTILIZATION = 45

# the register file's snapshot and readback ports need a longer die edge than its cells
ifeq ($(SYN_UNIT),tic_regs)
  export CORE_UTILIZATION = 20
endif
export PLACE_DENSITY = 0.6

# at 45% the detailed placement of global-route repair finds no site for four
# of the buffers it inserts in tic_est_weight
ifeq ($(SYN_UNIT),tic_est_weight)
  export CORE_UTILIZATION = 30
endif

# at 45% the detailed router of tic_loop kept thousands of violations after two
# and a half hours
ifeq ($(SYN_UNIT),tic_loop)
  export CORE_UTILIZATION = 30
endif

# Every input of tic_est_ctrl that is registered with no logic in between needs
# hold buffers against the SDC's 120 ps minimum input delay, more than the
# flow's CTS repair may insert, so the repair runs after CTS with its own limit,
# and at 45% utilization detailed placement found no site for its 21,172 buffers.
ifeq ($(SYN_UNIT),tic_est_ctrl)
  export CORE_UTILIZATION = 25
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL = $(TIC_SYN_DIR)/cts_repair.tcl
  export TIC_CTS_BUFFER_PERCENT = 60
endif

# the incremental repair of global routing in tic_est_xspec had not finished after three
# hours, so it is skipped and the routed unit is timed at both corners as every other
ifeq ($(SYN_UNIT),tic_est_xspec)
  export SKIP_INCREMENTAL_REPAIR = 1
endif

# the window table of tic_est_fft (512 x 15 bits) is a constant, but the flow
# counts it as a memory and stops above 4,096 bits
ifneq ($(filter $(SYN_UNIT),tic_stats tic_est_fft),)
  export SYNTH_MEMORY_MAX_BITS = 8192
endif

# RAM macro units, with room at the die edge for the power ring
ifneq ($(filter $(SYN_UNIT),tic_stats tic_est_fft tic_est_xspec tic_est_weight),)
  export PDN_TCL = $(TIC_SYN_DIR)/pdn_macros.tcl
  export MACRO_ROWS_HALO_X = 2
  export MACRO_ROWS_HALO_Y = 2
  export CORE_MARGIN = 2
endif
