bind tic_eq_top tic_fv_eq_latency u_fv_eq_latency (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .i_out_valid(o_valid)
);

bind tic_eq_coef tic_fv_eq_swap_coef #(
    .NUM_CH   (NUM_CH),
    .EQ_SHAPES(EQ_SHAPES)
) u_fv_eq_swap (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_mode         (i_mode),
    .i_apply_pending(o_apply_pending),
    .i_fg           (i_fg),
    .i_commit       (i_commit),
    .i_commit_swap  (i_commit_swap),
    .i_commit_track (i_commit_track),
    .i_shadow       (shd_r),
    .i_coef         (o_coef),
    .i_state        (o_state),
    .i_swap_count   (o_swap_count),
    .i_track_count  (o_track_count)
);

bind tic_eq_apply tic_fv_eq_swap_apply #(
    .NUM_CH   (NUM_CH),
    .EQ_SHAPES(EQ_SHAPES)
) u_fv_eq_swap (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_bypass  (i_bypass),
    .i_coef    (i_coef),
    .i_set     (i_set),
    .i_coef_use(coef_use),
    .i_out_set (o_set)
);
