EQ_TOP ?= tic_eq_top
EQ_PARAMS ?= 8-16-3-15

export DESIGN_NAME = $(EQ_TOP)
export DESIGN_NICKNAME = $(EQ_TOP)
TIC_FILE_LIST = rtl/tic_eq.f
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# parameters as NUM_CH-IN_W-EQ_SHAPES-BASIS_TAPS
EQ_SET := $(subst -, ,$(EQ_PARAMS))
EQ_NUM_CH := $(word 1,$(EQ_SET))
EQ_IN_W := $(word 2,$(EQ_SET))
EQ_SHAPES := $(word 3,$(EQ_SET))
EQ_BASIS_TAPS := $(word 4,$(EQ_SET))
EQ_PARAMS_tic_eq_top = NUM_CH $(EQ_NUM_CH) IN_W $(EQ_IN_W) EQ_SHAPES $(EQ_SHAPES) \
  BASIS_TAPS $(EQ_BASIS_TAPS)
EQ_PARAMS_tic_eq_regs = $(EQ_PARAMS_tic_eq_top)
EQ_PARAMS_tic_eq_coef = NUM_CH $(EQ_NUM_CH) EQ_SHAPES $(EQ_SHAPES)
EQ_PARAMS_tic_eq_in = NUM_CH $(EQ_NUM_CH) IN_W $(EQ_IN_W)
EQ_PARAMS_tic_eq_basis = EQ_SHAPES $(EQ_SHAPES) BASIS_TAPS $(EQ_BASIS_TAPS)
EQ_PARAMS_tic_eq_apply = NUM_CH $(EQ_NUM_CH) EQ_SHAPES $(EQ_SHAPES)
EQ_PARAMS_tic_eq_solve = NUM_CH $(EQ_NUM_CH) EQ_SHAPES $(EQ_SHAPES)
export VERILOG_TOP_PARAMS = $(EQ_PARAMS_$(EQ_TOP))

# the solver joins the top's file list when it is wired with the estimator
ifeq ($(EQ_TOP),tic_eq_solve)
  export VERILOG_FILES += $(addprefix $(TIC_ROOT)/rtl/,tic_loop_recip.sv tic_eq_solve_mul.sv \
    tic_eq_solve_update.sv tic_eq_solve_norm.sv tic_eq_solve_mac.sv tic_eq_solve.sv)
endif

ifeq ($(EQ_TOP),tic_eq_top)
  export SYNTH_KEEP_MODULES = tic_eq_regs$$tic_eq_top.u_regs tic_eq_coef$$tic_eq_top.u_coef \
    tic_eq_in$$tic_eq_top.u_in tic_eq_basis$$tic_eq_top.u_basis tic_eq_apply$$tic_eq_top.u_apply
else
  export SYNTH_KEEP_MODULES :=
endif

# the equalizer has no RAM macros and no ROM above the flow's own limit
TIC_MACROS :=
export SYNTH_MEMORY_MAX_BITS = 4096
