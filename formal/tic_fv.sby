[tasks]
latency : engine_top
spacing : engine_top
swap : engine_top
swap_window : engine_top
regs
eq_latency : eq_top
eq_swap : eq_top
eq_swap_coef
eq_regs

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
latency: read_slang -D FV_LATENCY -D SYNTHESIS -D FORMAL --blackboxed-module tic_loop --blackboxed-module tic_stats --blackboxed-module tic_qual --blackboxed-module tic_regs -f rtl/tic.f macro_stubs.sv -f formal/tic_fv.f formal/tic_fv_top.sv --top tic_fv_top
spacing: read_slang -D FV_SPACING -D SYNTHESIS -D FORMAL --blackboxed-module tic_loop --blackboxed-module tic_stats --blackboxed-module tic_qual --blackboxed-module tic_regs -f rtl/tic.f macro_stubs.sv -f formal/tic_fv.f formal/tic_fv_top.sv --top tic_fv_top
swap: read_slang -D FV_SWAP -D SYNTHESIS -D FORMAL --blackboxed-module tic_loop --blackboxed-module tic_stats --blackboxed-module tic_qual --blackboxed-module tic_regs -f rtl/tic.f macro_stubs.sv -f formal/tic_fv.f formal/tic_fv_top.sv --top tic_fv_top
swap_window: read_slang -D FV_SWAP -D FV_WSTART_FREE -D SYNTHESIS -D FORMAL --blackboxed-module tic_loop --blackboxed-module tic_stats --blackboxed-module tic_qual --blackboxed-module tic_regs -f rtl/tic.f macro_stubs.sv -f formal/tic_fv.f formal/tic_fv_top.sv --top tic_fv_top
regs: read_slang -D FORMAL -D SYNTHESIS rtl/tic_pkg.sv rtl/tic_regs.sv formal/tic_fv_regs.sv --top tic_fv_regs
regs: prep -top tic_fv_regs
engine_top: hierarchy -top tic_fv_top
engine_top: cutpoint -blackbox
swap_window: cutpoint w:u_dut.u_coef.wstart_r
engine_top: prep -top tic_fv_top
eq_latency: read_slang -D FV_EQ_LATENCY -D SYNTHESIS -D FORMAL --blackboxed-module tic_eq_regs -f rtl/tic_eq.f formal/tic_fv_eq_latency.sv formal/tic_fv_eq_swap_coef.sv formal/tic_fv_eq_swap_apply.sv formal/tic_fv_eq_bind.sv formal/tic_fv_eq_top.sv --top tic_fv_eq_top
eq_swap: read_slang -D FV_EQ_SWAP -D SYNTHESIS -D FORMAL --blackboxed-module tic_eq_regs --blackboxed-module tic_eq_basis -f rtl/tic_eq.f formal/tic_fv_eq_latency.sv formal/tic_fv_eq_swap_coef.sv formal/tic_fv_eq_swap_apply.sv formal/tic_fv_eq_bind.sv formal/tic_fv_eq_top.sv --top tic_fv_eq_top
eq_swap_coef: read_slang -D FV_EQ_SWAP -D SYNTHESIS -D FORMAL rtl/tic_eq_pkg.sv rtl/tic_eq_coef.sv formal/tic_fv_eq_swap_coef.sv formal/tic_fv_eq_coef.sv --top tic_fv_eq_coef
eq_swap_coef: hierarchy -top tic_fv_eq_coef
eq_swap_coef: prep -top tic_fv_eq_coef
eq_regs: read_slang -D FORMAL -D SYNTHESIS rtl/tic_eq_pkg.sv rtl/tic_eq_regs.sv formal/tic_fv_eq_regs.sv --top tic_fv_eq_regs
eq_regs: prep -top tic_fv_eq_regs
eq_top: hierarchy -top tic_fv_eq_top
eq_top: cutpoint -blackbox
eq_top: prep -top tic_fv_eq_top
memory_map

[files]
rtl ../rtl
macro_stubs.sv ../dv/unit/est_fft/macro_stubs.sv
formal/tic_fv.f tic_fv.f
formal/tic_fv_latency.sv tic_fv_latency.sv
formal/tic_fv_swap_coef.sv tic_fv_swap_coef.sv
formal/tic_fv_swap_ingest.sv tic_fv_swap_ingest.sv
formal/tic_fv_swap_diff.sv tic_fv_swap_diff.sv
formal/tic_fv_bind.sv tic_fv_bind.sv
formal/tic_fv_top.sv tic_fv_top.sv
formal/tic_fv_regs.sv tic_fv_regs.sv
formal/tic_fv_eq_latency.sv tic_fv_eq_latency.sv
formal/tic_fv_eq_swap_coef.sv tic_fv_eq_swap_coef.sv
formal/tic_fv_eq_swap_apply.sv tic_fv_eq_swap_apply.sv
formal/tic_fv_eq_bind.sv tic_fv_eq_bind.sv
formal/tic_fv_eq_top.sv tic_fv_eq_top.sv
formal/tic_fv_eq_coef.sv tic_fv_eq_coef.sv
formal/tic_fv_eq_regs.sv tic_fv_eq_regs.sv
