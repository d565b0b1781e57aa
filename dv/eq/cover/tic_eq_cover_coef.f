dv/eq/cover/tic_eq_cover.sv
dv/eq/cover/tic_eq_cover_coef_bind.sv
dv/eq/cover/tic_eq_cover_coef_final.sv
dv/eq/cover/tic_eq_cover_write.cpp
