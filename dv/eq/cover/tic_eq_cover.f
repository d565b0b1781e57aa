dv/eq/cover/tic_eq_cover.sv
dv/eq/cover/tic_eq_cover_bind.sv
dv/eq/cover/tic_eq_cover_coef_bind.sv
