# reset tree is built from here on, so time it again
unset_path_exceptions -from [get_ports i_rst_n] -setup -hold
