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
# Abc buffers only the logic it sees, so each ledger address bit still drives 384 macro pins
# from one gate. The pre-placement repair builds the buffer trees in memory only, so the figures
# below include buffers but no wire parasitics.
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

# The verdict of an order reaches the buckets, the egress verdict, the install marks and the ledger
# write enable. A report's hit and leaves come from the forwarded OOT row and reach the ledger entry.
set order_commit_ends [cells_of {
  u_rate.account_bucket_r* u_rate.global_bucket_r* u_egress.pass_r* u_egress.order_pass_r*
  u_egress.data_r* u_oot.hist_installed_r* u_ledger.history_valid_r* u_ledger.write_valid_r*
}]
set report_row_starts [cells_of {
  u_oot.s7_row_r* u_oot.match_r* u_oot.hist_row_r* u_oot.hist_installed_r*
}]
set report_commit_ends [cells_of {u_ledger.history_entry_r* u_oot.hist_row_r* u_oot.write_r*}]
set partial_products [cells_of {u_check.partial_*_s2_r*}]
set partial_sums [cells_of {u_check.middle_s3_r* u_check.outer_s3_r*}]
set products [cells_of {u_check.product_s4_r*}]
set notional_limits [cells_of {u_check.max_notional_s4_r*}]
set stage_1_order [cells_of {u_ingress.o_s1_order*}]
set oot_row_sources [cells_of {
  u_oot.u_table.* u_oot.hold_row_r* u_oot.hold_valid_r* u_oot.collision_r* u_oot.hist_row_r*
}]
set ledger_read_pins [get_pins u_ledger.u_table.*/raddr_in*]
set stream_readies [get_ports {i_fwd_tready i_rej_tready}]

set classes [list \
  "commit, orders" [list -from [all_registers] -to $order_commit_ends] \
  "commit, reports" [list -from $report_row_starts -to $report_commit_ends] \
  "notional stage 1, partial products" [list -from $stage_1_order -to $partial_products] \
  "notional stage 2, partial sums" [list -from $partial_products -to $partial_sums] \
  "notional stage 3, product" [list -from $partial_sums -to $products] \
  "notional stage 4, limit compare" [list -from [concat $products $notional_limits] \
    -to [get_cells u_check.notional_s5_r*]] \
  "advance fan-out" [list -from $stream_readies -to [all_registers]] \
  "output treadys to o_order_tready" [list -from $stream_readies -to [get_ports o_order_tready]] \
  "stage-5 report key to ledger read address" [list -from $oot_row_sources -to $ledger_read_pins] \
  "reset" [list -from [get_ports i_rst_n]] \
  "register to register" [list -from [all_registers] -to [all_registers]] \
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
