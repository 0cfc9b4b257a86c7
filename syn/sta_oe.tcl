# LOAD
# The constraints are read from the source file, so a change to them needs no new synthesis.
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(PLATFORM_TCL)
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set reports $::env(REPORTS_DIR)
set fields {fanout capacitance slew}

# BUFFERING
# Abc buffers only the logic it sees, so the figures below come after the pre-placement repair,
# which builds the buffer trees of the wide selects in memory only. They include buffers but no
# wire parasitics.
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/sta_drv_raw.rpt
repair_design -pre_placement
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/sta_drv.rpt

# PATH CLASSES
proc cells_of {patterns} {
  set found {}
  foreach pattern $patterns {
    set found [concat $found [get_cells -quiet $pattern]]
  }
  return $found
}

set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
set sequential [concat [all_registers] $macros]

# Synthesis names a register after the port it drives, if it drives one (u_sched.o_grant is
# the grant register).

# The TCP checksum adds the payload sum to the header sum and must be in the frame's slot
# before beat 3 is built.
set checksum_fold_starts [cells_of {u_txframe.u_csum.header_sum_r* u_txframe.u_csum.o_tcp_*}]
set frame_slots [cells_of {u_txframe.slot_r*}]

# The four-tuple match classifies a frame at its TCP beat
set match_ends [cells_of {
  u_rxparse.ip_hit_r* u_rxparse.class_app_r* u_rxparse.class_store_r* u_rxparse.class_conn_r*
}]

# The frame builder takes the grant register and the message end event into a frame slot
set grant_starts [cells_of {u_sched.o_grant* u_txin.o_end* u_txin.end_*}]
set frame_builder [cells_of {u_txframe.*}]

# Eligibility, the window room and the round robin end in the grant register and the
# per-connection state of the scheduler
set arbitration_ends [cells_of {
  u_sched.o_grant* u_sched.grant_above_r* u_sched.host_turn_r* u_sched.g_conn*
}]

# The first beat of a message is checked and pushed into the send buffer in its own cycle
set message_starts [concat [get_ports {i_msg_* i_verdict_*}] [cells_of {u_txin.*}]]
set send_buffer [cells_of {u_txbuf.*}]

set classes [list \
  "checksum fold into beat 3" [list -from $checksum_fold_starts -to $frame_slots] \
  "four-tuple match" [list -from $sequential -to $match_ends] \
  "abort-mark multiplexer" [list -to [get_ports o_mac_tx_tuser]] \
  "message ready" [list -to [get_ports o_msg_tready]] \
  "grant capture" [list -from $grant_starts -to $frame_builder] \
  "window check and arbitration" [list -to $arbitration_ends] \
  "message input to send-buffer push" [list -from $message_starts -to $send_buffer] \
  "input ports to registers" [list -from [all_inputs -no_clocks] -to $sequential] \
  "registers to outputs" [list -from $sequential -to [all_outputs]] \
  "into RAM macros" [list -to $macros] \
  "out of RAM macros" [list -from $macros] \
  "reset" [list -from [get_ports i_rst_n]] \
  "register to register" [list -from $sequential -to $sequential] \
  "all paths" {} \
]

# REPORTS
set summary [open $reports/sta_summary.rpt w]
puts $summary [format "%-44s %10s  %s" "Path class (slow corner, setup, no wires)" "Slack ps" "Endpoint"]
file delete $reports/sta_paths.rpt
foreach {name options} $classes {
  set ends [find_timing_paths {*}$options -path_delay max -scenes WC -group_path_count 1]
  if { [llength $ends] == 0 } {
    puts $summary [format "%-44s %10s  %s" $name "none" "no path found"]
    continue
  }
  set end [lindex $ends 0]
  set slack [format "%.1f" [get_property $end slack]]
  set endpoint [get_full_name [get_property $end endpoint]]
  puts $summary [format "%-44s %10s  %s" $name $slack $endpoint]
  set paths [open $reports/sta_paths.rpt a]
  puts $paths "==== $name"
  close $paths
  report_checks {*}$options -path_delay max -scenes WC -fields $fields >> $reports/sta_paths.rpt
}
close $summary

report_worst_slack -max >> $reports/sta_summary.rpt
report_tns -max >> $reports/sta_summary.rpt
report_worst_slack -min >> $reports/sta_summary.rpt
report_checks -path_delay max -scenes WC -group_path_count 100 -format end > $reports/sta_worst.rpt
report_checks -path_delay min -scenes BC -group_path_count 20 -format end > $reports/sta_hold.rpt
