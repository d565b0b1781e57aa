set clk_period 3000
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# The SoC drives every input from a register on i_clk and captures every output
# in a register on i_clk. Its side of each path is given 900 ps (clock-to-q and
# routing in, routing and setup out), which leaves 1200 ps inside the block for
# the few input-to-output paths such as i_rst_n to o_valid. The SoC's launching
# registers sit on the same clock tree as the block's, so the earliest input
# change is taken as 120 ps (their insertion delay plus clock-to-q at the fast
# corner). An output must not change within 20 ps of the edge, the hold time of
# the capturing register.
set inputs [all_inputs -no_clocks]
set_input_delay -max 900 -clock i_clk $inputs
set_input_delay -min 120 -clock i_clk $inputs
set_output_delay -max 900 -clock i_clk [all_outputs]
set_output_delay -min -20 -clock i_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

