# LOAD
# PRG_PLACE_STAGE=global times the database that global placement wrote, with the buffering of
# its last timing-driven pass, when the later placement steps have not run.
source $::env(SCRIPTS_DIR)/load.tcl
if { [info exists ::env(PRG_PLACE_STAGE)] && $::env(PRG_PLACE_STAGE) == "global" } {
  load_design 3_3_place_gp.odb 2_floorplan.sdc
} else {
  load_design 3_place.odb 3_place.sdc
}
estimate_parasitics -placement

set out [open $::env(REPORTS_DIR)/prg_place_summary.txt w]
proc record {name value} {
  global out
  puts $out "$name $value"
  puts "$name $value"
}

# TIMING
# Setup at the slow corner with placement parasitics and an ideal clock, before clock tree
# synthesis.
set worst [find_timing_paths -path_delay max -scenes WC -group_path_count 1]
if { [llength $worst] == 0 } {
  puts "no setup path found"
  exit 1
}
set slack [get_property [lindex $worst 0] slack]
set tns 0.0
set failing [find_timing_paths -path_delay max -scenes WC -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0]
foreach path $failing {
  set tns [expr { $tns + [get_property $path slack] }]
}
record "setup_wns_ps WC" [format "%.1f" $slack]
record "setup_tns_ps WC" [format "%.1f" $tns]
record "setup_failing_endpoints WC" [llength $failing]
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout capacitance slew} \
  > $::env(REPORTS_DIR)/prg_place_paths.rpt

# CELLS
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![is_physical_only_master $master] } {
    incr cells
  }
}
record standard_cells $cells
record macros $macros
close $out

if { $slack < 0 } {
  puts "setup slack is negative at the slow corner after placement"
  exit 1
}
