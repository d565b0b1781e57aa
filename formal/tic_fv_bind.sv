bind tic_top tic_fv_latency u_fv_latency (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .i_out_valid(o_valid)
);

bind tic_coef tic_fv_swap_coef #(
    .NUM_CH(NUM_CH)
) u_fv_swap (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wstart    (o_tag.wstart),
    .i_act_off   (o_act_off),
    .i_act_gain  (o_act_gain),
    .i_act_skew  (o_act_skew),
    .i_state_off (o_state_off),
    .i_state_gain(o_state_gain),
    .i_state_skew(o_state_skew),
    .i_epoch     (o_epoch)
);

bind tic_ingest tic_fv_swap_ingest #(
    .NUM_CH(NUM_CH)
) u_fv_swap (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_act_off  (i_act_off),
    .i_act_gain (i_act_gain),
    .i_off_used (off_set),
    .i_gain_used(gain_copy_r)
);

bind tic_diff tic_fv_swap_diff #(
    .NUM_CH(NUM_CH)
) u_fv_swap (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bypass   (tag_r[SKEW_STAGE-1].bypass),
    .i_act_skew (i_act_skew),
    .i_skew_copy(skew_nxt),
    .i_skew_used(skew_use)
);
