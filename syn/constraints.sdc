current_design prg_top

# CLOCK
# Times are in picoseconds. 2777 ps is 360 MHz.
set clk_period 2777
create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set stream_readies [get_ports {i_fwd_tready i_rej_tready}]

# INPUTS
# Neighbouring blocks launch every input from their own flops on i_clk and may spend 1100 ps of
# the cycle on it. The 50 ps minimum is their clock-to-output.
set_input_delay -clock i_clk -max 1100 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The output treadys drive advance, which enables every pipeline flop and RAM read strobe and
# reaches o_order_tready through one gate. They get 800 ps so that the enable tree keeps about
# 1.9 ns and the path to o_order_tready keeps about 0.9 ns.
set_input_delay -clock i_clk -max 800 $stream_readies

# The reset comes straight from the reset synchronizer flop, and its tree reaches every control
# flop, so it gets a smaller input delay than the data inputs.
set_input_delay -clock i_clk -max 500 [get_ports i_rst_n]

# OUTPUTS
# Receivers capture every output in a flop on i_clk with 1100 ps of their own logic in front and
# a hold time of 20 ps.
set_output_delay -clock i_clk -max 1100 [all_outputs]
set_output_delay -clock i_clk -min -20 [all_outputs]
set_load 4 [all_outputs]

# EXCEPTIONS
# None. Every path is a single-cycle path of the one clock, the reset included, because the
# reset is synchronous.
