rtl/tic_eq_pkg.sv
rtl/tic_eq_basis_pkg.sv
rtl/tic_eq_in.sv
rtl/tic_eq_basis_fir.sv
rtl/tic_eq_basis.sv
rtl/tic_eq_apply.sv
rtl/tic_eq_coef.sv
rtl/tic_eq_regs.sv
rtl/tic_eq_top.sv
