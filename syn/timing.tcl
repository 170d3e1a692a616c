source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NAME)
set stage $::env(SGN_STAGE)

# DESIGN
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # rst_n drives every flop on one unbuffered net until placement buffers it. Its paths are timed after
  # layout, so they would only hide the data paths here.
  set_false_path -from [get_ports rst_n]
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

# PORT DELAYS
# Every port but the clock must carry both a minimum and a maximum delay, or its hold or setup
# paths go untimed without a message. The check reads the constraints back as STA holds them.
set written [file join $::env(OBJECTS_DIR) sgn_ports.sdc]
write_sdc $written
set bounds {}
set handle [open $written]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(?:input|output)_delay .*\[get_ports \{(.*)\}\]} $line -> names]} {
    continue
  }
  set kinds {min max}
  if {[string match "* -min *" $line]} {
    set kinds {min}
  } elseif {[string match "* -max *" $line]} {
    set kinds {max}
  }
  foreach name $names {
    foreach kind $kinds {
      dict set bounds $name $kind 1
    }
  }
}
close $handle
set ports [concat [all_inputs -no_clocks] [all_outputs]]
set unbounded {}
foreach port $ports {
  set name [get_full_name $port]
  if {![dict exists $bounds $name min] || ![dict exists $bounds $name max]} {
    lappend unbounded $name
  }
}
if {[llength $unbounded] > 0} {
  error "ports without both a minimum and a maximum delay: [lrange $unbounded 0 19]"
}

# CELL COUNTS
# A unit is the first level of the instance name, whichever separator the netlist used. Cells that
# sit in the top module itself are counted under its name.
set cells 0
set macros 0
set units {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master] || [$master isFiller]} {
    continue
  }
  set unit $design
  regexp {^([^/.]+)[/.]} [$inst getName] match unit
  if {![dict exists $units $unit]} {
    dict set units $unit {cells 0 macros 0}
  }
  if {[$master getType] eq "BLOCK"} {
    incr macros
    dict update units $unit counts {dict incr counts macros}
  } else {
    incr cells
    dict update units $unit counts {dict incr counts cells}
  }
}

source [file join [file dirname [info script]] paths.tcl]

set report [open $::env(WORK_HOME)/${design}_${stage}.txt w]
puts $report "design $design, stage $stage, clock period [format %.0f [get_property [get_clocks clk] period]] ps"
puts $report "standard cells $cells, macros $macros, [llength $ports] ports with minimum and maximum delays"
puts $report "size [expr {[info exists ::env(SGN_SIZE)] ? $::env(SGN_SIZE) : {full}}]"
puts $report ""
puts $report "instance         cells  macros"
foreach unit [lsort [dict keys $units]] {
  puts $report [format "%-14s %7d  %6d" $unit \
    [dict get $units $unit cells] [dict get $units $unit macros]]
}

# ELECTRICAL REPAIR
# Synthesis sizes each module for a nominal load and leaves high-fanout nets unbuffered, such as a
# record bus that feeds eight streams or write data to 64 macro pins. Before placement the nets are
# buffered and the drivers resized against the library's slew, load and fanout limits, with no wire
# load, so nets that cross the die come out optimistic. The slack before that step is written first,
# because the repair of the joined netlist takes longest.
# The reset net is left out of the repair, because its paths are not timed here and buffering its
# fanout, every flop of the design, only adds to the longest step of the joined netlist.
if {$stage eq "synth"} {
  puts $report "\nbefore buffering and resizing"
  foreach corner $::env(CORNERS) {
    puts $report [format "%-6s  %16.1f  %15.1f" $corner \
      [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
  }
  flush $report
  set_dont_touch [get_nets -quiet rst_n]
  repair_design -pre_placement
}

puts $report ""
puts $report "corner  setup slack (ps)  hold slack (ps)"
foreach corner $::env(CORNERS) {
  puts $report [format "%-6s  %16.1f  %15.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}
flush $report

# LAYOUT
# A signal net with two or more pins and no wire was left unrouted. The power figure takes the
# switching activity of SGN_ACTIVITY (a SAIF or VCD file, with SGN_ACTIVITY_SCOPE naming the unit's
# instance in it) and otherwise the flow's default activity.
if {$stage eq "final"} {
  set block [ord::get_db_block]
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "\nunrouted nets $unrouted"

  set activity default
  if {[info exists ::env(SGN_ACTIVITY)] && $::env(SGN_ACTIVITY) ne ""} {
    set activity $::env(SGN_ACTIVITY)
    if {[string match *.saif $activity]} {
      read_saif -scope $::env(SGN_ACTIVITY_SCOPE) $activity
    } else {
      read_vcd -scope $::env(SGN_ACTIVITY_SCOPE) $activity
    }
  }
  package require json
  foreach corner $::env(CORNERS) {
    set power_file [file join $::env(OBJECTS_DIR) sgn_power_$corner.json]
    report_power -corner $corner -format json > $power_file
    set handle [open $power_file]
    set power [::json::json2dict [read $handle]]
    close $handle
    puts $report [format "power %s %.6f W, activity %s" $corner [dict get $power Total total] $activity]
  }
}

# WORST PATHS
set unit_ends {}
if {$stage eq "synth" && $design eq "sgn_top"} {
  foreach unit [lsort [dict keys $units]] {
    set ends [get_cells -quiet [list $unit/* $unit.*]]
    if {$unit ne $design && [llength $ends] > 0} {
      dict set unit_ends $unit $ends
    }
  }
}
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts $report "\nworst $check paths at $corner: slack (ps), depth, start -> end"
    dict for {unit ends} $unit_ends {
      foreach path_end [find_timing_paths -path_delay $check -corner $corner -to $ends] {
        puts $report "$unit [path_line $path_end]"
      }
    }
    foreach path_end [find_timing_paths -path_delay $check -corner $corner -group_path_count 5] {
      puts $report "all [path_line $path_end]"
    }

    # A path through the unit from port to port has no budget under the cut split, so the worst
    # path between its own flops is printed apart and not hidden behind those.
    foreach path_end [find_timing_paths -path_delay $check -corner $corner -from [all_registers] \
                        -to [all_registers]] {
      puts $report "flops [path_line $path_end]"
    }
  }
}
close $report

report_checks -path_delay max -corner WC -fields {slew cap fanout} -format full_clock_expanded
report_checks -path_delay min -corner BC -fields {slew cap fanout} -format full_clock_expanded
