bind tic_eq_coef tic_eq_cover_final u_cover_final ();
