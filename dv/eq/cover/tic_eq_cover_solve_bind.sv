bind tic_eq_solve tic_eq_cover_solve #(
    .ORDERS(ORDERS),
    .MODES (MODES)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (i_start),
    .i_cold_restart(i_cold_restart),
    .i_order_en    (i_order_en[ORDERS-1:0]),
    .i_commit      (o_commit),
    .i_done        (o_done),
    .i_held        (o_held),
    .i_clamp       (o_clamp),
    .i_converged   (o_converged)
);

bind tic_eq_solve tic_eq_cover_final u_cover_final ();
