rtl/tic_pkg.sv
rtl/tic_diff_coef_pkg.sv
rtl/tic_est_tables_pkg.sv
rtl/tic_coef.sv
rtl/tic_ingest.sv
rtl/tic_diff.sv
rtl/tic_stats.sv
rtl/tic_qual_sub.sv
rtl/tic_qual.sv
rtl/tic_loop_recip.sv
rtl/tic_loop_off_step.sv
rtl/tic_loop.sv
rtl/tic_regs.sv
rtl/tic_top.sv
rtl/tic_ram_sp.sv
rtl/tic_est_fft_cap.sv
rtl/tic_est_fft_win.sv
rtl/tic_est_fft_bfly.sv
rtl/tic_est_fft_split.sv
rtl/tic_est_fft.sv
rtl/tic_est_weight.sv
rtl/tic_est_xspec_lane.sv
rtl/tic_est_xspec.sv
rtl/tic_loop_solve_mul.sv
rtl/tic_loop_solve.sv
rtl/tic_est_ctrl_sums.sv
rtl/tic_est_ctrl.sv
