formal/tic_fv_latency.sv
formal/tic_fv_swap_coef.sv
formal/tic_fv_swap_ingest.sv
formal/tic_fv_swap_diff.sv
formal/tic_fv_bind.sv
