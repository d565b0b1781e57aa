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
