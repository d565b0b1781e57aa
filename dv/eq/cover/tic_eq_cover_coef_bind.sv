bind tic_eq_coef tic_eq_cover_coef u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_mode          (i_mode),
    .i_apply         (i_apply),
    .i_apply_swap    (apply_swap),
    .i_commit        (i_commit),
    .i_commit_swap   (commit_swap),
    .i_tag_match     (tag_match),
    .i_tracking      (tracking),
    .i_tracking_r    (tracking_r),
    .i_swap          (swap),
    .i_swap_count_max(swap_count_r == '1)
);
