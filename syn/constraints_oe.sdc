# CLOCK
# Times are in picoseconds. 2777 ps is 360 MHz.
set clk_period 2777
create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set stream_readies [get_ports {i_mac_tx_tready i_app_tready i_host_rx_tready}]

# INPUTS
# Neighbouring blocks launch every input from their own flops on i_clk and may spend 1100 ps of
# the cycle on it. The 50 ps minimum is their clock-to-output. The MAC receive input has no
# ready, so the engine can never hold a beat back, and the parse captures each beat in its input
# register behind nothing more than the beat counter. It takes the same budget as the other
# data inputs.
set_input_delay -clock i_clk -max 1100 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The MAC's tready is the load enable of the MAC output register and of the frame builder's beat
# counter, slot pointers and payload queue, and the app and host treadys pop the receive output
# queues. They get 800 ps, as the gate's output treadys do, so that these enable trees keep
# about 1.9 ns.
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

# The abort mark is not a flop output. It is decided in the cycle its last beat is first valid,
# through one AND-OR level from the verdict table selected by the frame's verdict index, so
# that a verdict at the deadline is in time. The engine promises it 1000 ps after the edge,
# which covers 300 ps of clock tree latency, the flop and that level, and the MAC keeps the rest
# of the cycle to corrupt the FCS.
set_output_delay -clock i_clk -max 1777 [get_ports o_mac_tx_tuser]

# With the gate in front, o_msg_tready is the gate's forward tready, which its constraints take
# 800 ps after the edge because it drives the gate's advance enable. The engine therefore
# promises it at 800 ps.
set_output_delay -clock i_clk -max 1977 [get_ports o_msg_tready]

# EXCEPTIONS
# None. Every path is a single-cycle path of the one clock, the reset included, because the
# reset is synchronous.
