dv/eq/cover/tic_eq_cover.sv
dv/eq/cover/tic_eq_cover_solve_bind.sv
dv/eq/cover/tic_eq_cover_write.cpp
