# CLOCK
# Times are in picoseconds. 2777 ps is 360 MHz.
set clk_period 2777
create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set stream_readies [get_ports -quiet {i_fwd_tready i_rej_tready}]

# INPUTS
# Neighbouring blocks launch every input from their own flops on i_clk and may spend 1100 ps of
# the cycle on it. The 50 ps minimum is their clock-to-output.
set_input_delay -clock i_clk -max 1100 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The output treadys drive advance, which enables every pipeline flop and RAM read strobe and
# reaches o_order_tready through one gate. They get 800 ps so that the enable tree keeps about
# 1.9 ns and the path to o_order_tready keeps about 0.9 ns.
if {[llength $stream_readies] > 0} {
  set_input_delay -clock i_clk -max 800 $stream_readies
}

# The reset comes straight from the reset synchronizer flop, and its tree reaches every control
# flop, so it gets a smaller input delay than the data inputs.
set_input_delay -clock i_clk -max 500 [get_ports i_rst_n]

# UNIT PORTS
# Units laid out on their own meet their neighbours at ports that prg_top does not have, and
# get the budgets of the gate's own ports except where a port is known to start or end at a
# register. Inputs that come straight from a pipeline register (the event slots of
# prg_ingress and the stage-7 room values of prg_check) get 600 ps, which covers up to 300 ps
# of clock tree latency at the launching register, its 150 ps clock-to-output and the wire.
# The stage-7 report match of the open-order table and the ledger's limit compares start from
# them and need 650 to 800 ps before they leave the unit.
set registered_inputs [get_ports -quiet {i_event_s4* i_event_s5* i_event_s6* i_event_s7*
  i_s7_long_room* i_s7_short_room*}]
if {[llength $registered_inputs] > 0} {
  set_input_delay -clock i_clk -max 600 $registered_inputs
}

# OUTPUTS
# Receivers capture every output in a flop on i_clk with 1100 ps of their own logic in front and
# a hold time of 20 ps.
set_output_delay -clock i_clk -max 1100 [all_outputs]
set_output_delay -clock i_clk -min -20 [all_outputs]
set_load 4 [all_outputs]

# The ledger's saturation event only sets a sticky status flop in prg_csr, through one gate, so
# 300 ps covers that gate, the wire and the flop's setup. The event is formed after the report
# match of the open-order table, so it leaves the ledger late in the cycle.
set registered_outputs [get_ports -quiet {o_saturation_event}]
if {[llength $registered_outputs] > 0} {
  set_output_delay -clock i_clk -max 300 $registered_outputs
}

# EXCEPTIONS
# None. Every path is a single-cycle path of the one clock, the reset included, because the
# reset is synchronous.
