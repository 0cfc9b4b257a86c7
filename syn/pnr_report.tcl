# LOAD
# The routed design is timed with the parasitics that the flow extracted at the finish step.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/prg_pnr_summary.txt w]
proc record {name value} {
  global out
  puts $out "$name $value"
  puts "$name $value"
}

# TIMING
# TNS is the sum of the negative endpoint slacks, one path per endpoint.
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    if { [llength $worst] == 0 } {
      record "${check}_wns_ps $corner" none
      continue
    }
    record "${check}_wns_ps $corner" [format "%.1f" [get_property [lindex $worst 0] slack]]
    set tns 0.0
    set failing [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0]
    foreach path $failing {
      set tns [expr { $tns + [get_property $path slack] }]
    }
    record "${check}_tns_ps $corner" [format "%.1f" $tns]
    record "${check}_failing_endpoints $corner" [llength $failing]
  }
}

# CELLS AND AREA
set block [ord::get_db_block]
set cells 0
set macros 0
set flops 0
set cell_area 0.0
set macro_area 0.0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [is_physical_only_master $master] } {
    incr physical
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
    if { [string match DFF* [$master getName]] } {
      incr flops
    }
  }
}
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
set core_area [expr { [$core dx] * [$core dy] / $dbu / $dbu }]
set die [$block getDieArea]
set cell_area [expr { $cell_area / $dbu / $dbu }]
set macro_area [expr { $macro_area / $dbu / $dbu }]
record standard_cells $cells
record flops $flops
record macros $macros
record physical_only_cells $physical
record die_um [format "%.2fx%.2f" [expr { [$die dx] / $dbu }] [expr { [$die dy] / $dbu }]]
record core_area_um2 [format "%.1f" $core_area]
record cell_area_um2 [format "%.1f" $cell_area]
record macro_area_um2 [format "%.1f" $macro_area]
record utilization_percent [format "%.1f" [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]

# ROUTING
# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
record unrouted_nets $unrouted

# POWER
# Default switching activity, at each corner. The first four figures are the design totals.
foreach corner {WC BC} {
  set power [sta::design_power [sta::find_scene $corner]]
  record "power_mw $corner" [format "%.3f" [expr { [lindex $power 3] * 1e3 }]]
}

close $out
