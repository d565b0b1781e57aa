bind tic_eq_top tic_eq_cover_top u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_valid),
    .i_ovr          (i_ovr),
    .i_mode         (mode),
    .i_out_valid    (y_valid),
    .i_apply_pending(apply_pending)
);

bind tic_eq_top tic_eq_cover_final u_cover_final ();

bind tic_eq_apply tic_eq_cover_apply #(
    .NUM_CH(NUM_CH)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (valid_r[1]),
    .i_bypass     (bypass_r[1]),
    .i_set        (set_r[1]),
    .i_next_valid (i_valid),
    .i_next_bypass(i_bypass),
    .i_next_set   (i_set),
    .i_sat_valid  (valid_r[SAT_STAGE]),
    .i_sat        (sat_r),
    .i_y          (y_r)
);

bind tic_eq_regs tic_eq_cover_regs #(
    .NUM_CH(NUM_CH)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pstrb         (i_pstrb),
    .i_pready        (o_pready),
    .i_xfer          (xfer_r),
    .i_aligned       (aligned),
    .i_rd_first      (rd_first),
    .i_rd_done       (rd_done),
    .i_rd_err        (rd_err_r),
    .i_wr_fire       (wr_fire),
    .i_wr_en         (wr_en),
    .i_sel_none      (sel == SEL_NONE),
    .i_sel_ro        (sel_ro),
    .i_sel_legal     (sel_legal),
    .i_sel_ctrl      (sel == SEL_CTRL),
    .i_sel_fg        (sel == SEL_FG),
    .i_sel_apply     (sel == SEL_APPLY),
    .i_sel_sticky_ovr(sel == SEL_STICKY_OVR),
    .i_sel_irq_en    (sel == SEL_IRQ_EN),
    .i_sel_irq_status(sel == SEL_IRQ_STATUS),
    .i_set_mask      (set_mask[NUM_CH-1:0]),
    .i_set_irq       (set_mask[EQ_IRQ_SATURATION]),
    .i_apply         (o_apply),
    .i_ovr_ch        (i_ovr_ch),
    .i_sat_event     (sat_event),
    .i_sticky_ovr    (sticky_ovr_r),
    .i_sticky_osat   (sticky_osat_r),
    .i_irq           (o_irq)
);
