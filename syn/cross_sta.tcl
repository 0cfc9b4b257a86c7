# LIBRARIES
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# NETLISTS
# OpenSTA on its own keeps the hierarchy of prg_top as read, so each unit's parasitics can be read
# under the name of its instance.
read_verilog $::env(PRG_CROSS_NETLIST)
foreach unit $::env(PRG_CROSS_UNITS) {
  read_verilog $::env(PRG_CROSS_LAYOUTS)/$unit/flow/results/asap7/$unit/base/6_final.v
}
link_design prg_top
read_sdc $::env(SDC_FILE)

# PARASITICS
set instances {}
foreach unit $::env(PRG_CROSS_UNITS) {
  set found [get_cells -quiet -filter "ref_name == $unit" *]
  if { [llength $found] != 1 } {
    error "prg_top has [llength $found] instances of $unit"
  }
  set instance [get_full_name $found]
  read_spef -path $instance $::env(PRG_CROSS_LAYOUTS)/$unit/flow/results/asap7/$unit/base/6_final.spef
  lappend instances $instance
  set instance_of($unit) $instance
}
set_propagated_clock [all_clocks]

# RECEIVING WIRE
# OpenSTA ties the parasitics of a net to its driver, so the extracted wire from a unit's input pin
# to its first cell is dropped when the driver sits outside the unit. That wire is put back as a
# lumped load on prg_top's net, summed over the units that the net enters.
set input_wire [open $::env(PRG_CROSS_INPUT_WIRE)]
set loads [dict create]
while { [gets $input_wire line] >= 0 } {
  lassign $line unit port capacitance
  set pin [sta::find_pin $instance_of($unit)/$port]
  if { $pin == "NULL" } {
    error "prg_top has no pin $instance_of($unit)/$port"
  }
  set net [get_nets -of_objects $pin]
  set name [get_full_name $net]
  if { [dict exists $loads $name] } {
    set capacitance [expr { $capacitance + [lindex [dict get $loads $name] 1] }]
  }
  dict set loads $name [list $net $capacitance]
}
close $input_wire
set total 0.0
dict for {name load} $loads {
  lassign $load net capacitance
  set_load $capacitance $net
  set total [expr { $total + $capacitance }]
}

set out [open $::env(REPORTS_DIR)/prg_cross_summary.txt w]
proc record {line} {
  global out
  puts $out $line
  puts $line
}

proc unit_of {pin_name} {
  global instances
  set head [lindex [split $pin_name /] 0]
  if { $head in $instances && [string first / $pin_name] > 0 } {
    return $head
  }
  return top
}

# ANNOTATION
# Nets between units have no layout and no parasitics. Every other driver in a unit must reach all
# of its loads in its own unit through extracted wire, and a driver without parasitics must have
# no load at all (unused macro outputs and clock tree dummy loads).
with_output_to_variable text { report_parasitic_annotation -report_unannotated }
set report [open $::env(REPORTS_DIR)/prg_cross_parasitics.rpt w]
puts $report $text
close $report
set section none
set unannotated 0
set partial 0
set driver_unit top
foreach line [split $text \n] {
  if { [regexp {^Found \d+ unannotated drivers} $line] } {
    set section none_at_all
  } elseif { [regexp {^Found \d+ partially unannotated drivers} $line] } {
    set section partial
  } elseif { [regexp {^  (\S+)$} $line -> name] } {
    if { $section == "partial" && $driver_unit != "top" && [unit_of $name] == $driver_unit } {
      incr partial
    }
  } elseif { [regexp {^ (\S+)$} $line -> name] } {
    set driver_unit [unit_of $name]
    if { $section == "none_at_all" && $driver_unit != "top" } {
      set pin [get_pins $name]
      set net [get_nets -quiet -of_objects $pin]
      if { $net ni {"" NULL} } {
        if { [llength [get_pins -quiet -of_objects $net -filter "direction == input"]] > 0 } {
          incr unannotated
        }
      }
    }
  } elseif { [string trim $line] != "" } {
    error "cannot parse '$line' in the parasitic annotation report"
  }
}
record [format "input_wire_nets %d %.1f" [dict size $loads] $total]
record "unit_drivers_without_parasitics $unannotated"
record "unit_loads_without_parasitics $partial"

# CROSSING PINS
# A unit input that no top-level port drives is reached from another unit, either straight or
# through prg_top's own gates. One -through list of these pins selects every path between units.
set crossing {}
foreach instance $instances {
  foreach pin [get_pins -filter "direction == input" $instance/*] {
    if { [llength [get_ports -quiet -of_objects [get_nets -of_objects $pin]]] == 0 } {
      lappend crossing $pin
    }
  }
}
record "crossing_pins [llength $crossing]"

proc route {end} {
  set units {}
  foreach point [get_property $end points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if { $unit != [lindex $units end] } {
      lappend units $unit
    }
  }
  return [join $units >]
}

proc ps {seconds} {
  return [format "%.1f" [expr { $seconds * 1e12 }]]
}

# CLOCK LATENCY
# The clock arrival at every register endpoint, which differs from unit to unit because each unit
# has its own clock tree. It also gives the launch latency of the paths reported below, by the name
# of the launching instance.
foreach corner $::env(CORNERS) {
  foreach instance $instances {
    set low($instance) {}
    set high($instance) {}
  }
  foreach end [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
    -endpoint_path_count 1] {
    set endpoint [get_full_name [get_property $end endpoint]]
    set unit [unit_of $endpoint]
    if { $unit == "top" } {
      continue
    }
    set latency [$end target_clk_delay]
    set register_latency($corner,[file dirname $endpoint]) $latency
    if { $low($unit) == "" || $latency < $low($unit) } {
      set low($unit) $latency
    }
    if { $high($unit) == "" || $latency > $high($unit) } {
      set high($unit) $latency
    }
  }
  foreach instance $instances {
    if { $low($instance) == "" } {
      error "no register endpoint in $instance"
    }
    record "clock_latency_ps $corner $instance [ps $low($instance)] [ps $high($instance)]"
  }
}

proc launch_latency {corner end} {
  global register_latency
  set start [get_full_name [get_property $end startpoint]]
  if { [unit_of $start] == "top" } {
    return 0.0
  }
  set key $corner,[file dirname $start]
  if { ![info exists register_latency($key)] } {
    error "no clock latency known for the launch of $start"
  }
  return [ps $register_latency($key)]
}

# TIMING
# TNS is the sum of the negative endpoint slacks, one path per endpoint. The whole gate is timed
# first, then only the paths that cross from one unit into another.
set shown 8
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # A search frees the paths of the one before it, so the slack is read at once.
    set worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    if { [llength $worst] == 0 } {
      error "no $check path at $corner"
    }
    set end [lindex $worst 0]
    set wns [get_property $end slack]
    record [format "worst %s %s %.1f %s %s %s" $check $corner $wns \
      [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]] \
      [route $end]]
    set failing [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0]
    set tns 0.0
    set failed 0
    foreach end $failing {
      set slack [get_property $end slack]
      if { $slack < 0 } {
        set tns [expr { $tns + $slack }]
        incr failed
      }
    }
    record [format "%s %s %s %.1f %.1f %d" all $check $corner $wns $tns $failed]

    set ends [find_timing_paths -through $crossing -path_delay $delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1]
    if { [llength $ends] == 0 } {
      error "no $check path between units at $corner"
    }
    set wns {}
    set tns 0.0
    set failed 0
    set routes [dict create]
    foreach end $ends {
      set slack [get_property $end slack]
      if { $wns == "" || $slack < $wns } {
        set wns $slack
      }
      if { $slack < 0 } {
        set tns [expr { $tns + $slack }]
        incr failed
      }
      set path_route [route $end]
      if { [dict exists $routes $path_route] && [lindex [dict get $routes $path_route] 0] <= $slack } {
        continue
      }
      dict set routes $path_route [format "%.1f %s %s %s %s %s" $slack \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]] \
        [launch_latency $corner $end] [ps [$end target_clk_delay]] $path_route]
    }
    record [format "%s %s %s %.1f %.1f %d %d %d" cross $check $corner $wns $tns $failed \
      [llength $ends] [dict size $routes]]
    set worst_routes [lsort -real -index 0 [dict values $routes]]
    foreach path [lrange $worst_routes 0 [expr { $shown - 1 }]] {
      record "path $check $corner $path"
    }
  }
}

# FULL PATHS
set paths $::env(REPORTS_DIR)/prg_cross_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -through $crossing -path_delay $delay -scenes $corner -group_path_count 4 \
      -endpoint_path_count 1 -format full_clock_expanded -fields {cap slew fanout} >> $paths
  }
}

record "complete"
close $out
