dv/cover/tic_cover.sv
