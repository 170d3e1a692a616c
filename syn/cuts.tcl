# UNITS AND PARTITIONS
# SGN_UNITS names the units that make synth cuts apart, and SGN_PARTITIONS_<unit> the instances
# that make pnr lays out alone, as syn/flow.mk and syn/config.mk list them. Each partition and the
# rest of its unit get the names that make pnr gives them.
set regions {}
foreach unit $::env(SGN_UNITS) {
  lappend regions [list $unit $unit "" {}]
  set instances [expr {[info exists ::env(SGN_PARTITIONS_$unit)] ? $::env(SGN_PARTITIONS_$unit) : {}}]
  if {[llength $instances] > 0} {
    foreach instance $instances {
      set name ${unit}_[string map {/u_ _ .u_ _} [string range $instance 2 end]]
      lappend regions [list $name $unit $instance $instances]
    }
    lappend regions [list ${unit}_rest $unit "" $instances]
  }
}

# An instance path may cross a generate scope or a module that synthesis flattens (u_queue.u_fifo),
# so each prefix of its dotted names is tried as one cell name.
proc find_module {module path} {
  if {$path eq ""} {
    return $module
  }
  set names [split $path ./]
  for {set count 1} {$count <= [llength $names]} {incr count} {
    set cell [join [lrange $names 0 [expr {$count - 1}]] .]
    set modules [tee -q -s result.string select -list-mod $module/c:$cell %M]
    if {[llength $modules] == 1} {
      return [find_module [lindex $modules 0] [string range $path [expr {[string length $cell] + 1}] end]]
    }
  }
  error "cuts: $module has no instance $path"
}

# REGION
# The partitions of the unit keep their hierarchy while the rest is flattened, and the partitions
# nearest below the region are then cut out with their pins made ports, as syn/partition.tcl does.
proc build_region {unit path instances} {
  design -load elab
  set top "${unit}\$sgn_top.u_[string range $unit 4 end]"
  hierarchy -top $top
  set modules [dict create]
  foreach instance $instances {
    dict set modules $instance [find_module $top $instance]
    setattr -mod -set keep_hierarchy 1 [dict get $modules $instance]
  }
  flatten -noscopeinfo
  set module [expr {$path eq "" ? $top : [dict get $modules $path]}]

  foreach instance $instances {
    if {$path ne "" && ![string match $path/* $instance]} {
      continue
    }
    set below [expr {$path eq "" ? $instance : [string range $instance [string length $path/] end]}]
    if {[string first / $below] < 0} {
      expose -evert $module/c:$below
      delete -port $module/w:$below.clk
    }
  }
  hierarchy -top $module
}

# PORT TO PORT LOGIC
# Flops, RAM macros and the clock gate end every path, so they are removed with their outputs left
# undriven. Only logic reached from a data input can carry a path, and the rest is dropped before
# the remainder is mapped to gates and written as BLIF, one net a gate.
proc through_paths {name file partition} {
  flatten
  memory_map
  foreach box [tee -q -s result.string select -list-mod =A:blackbox] {
    delete t:$box
  }
  delete {t:$*dff*}
  select -set forward i:* w:clk %d w:rst_n %d %co*
  delete @forward %n t:* %i
  opt_clean
  techmap
  opt_clean
  write_blif $file

  set drivers [dict create]
  set sources [dict create]
  set outputs {}
  set copies [dict create]
  set last ""
  set handle [open $file]
  foreach line [split [read $handle] "\n"] {
    set words [regexp -all -inline {\S+} $line]
    if {$last ne "" && $words eq {1 1}} {
      dict set copies $last 1
    }
    set last ""
    switch -- [lindex $words 0] {
      .inputs {
        foreach bit [lrange $words 1 end] {
          regsub {\[\d+\]$} $bit {} port
          dict set sources $bit [expr {$port in {clk rst_n} ? {} : [list $port]}]
        }
      }
      .outputs {
        set outputs [lrange $words 1 end]
      }
      .names {
        dict set drivers [lindex $words end] [lrange $words 1 end-1]
        if {[llength $words] == 3} {
          set last [lindex $words end]
        }
      }
      .subckt - .gate - .latch {
        error "cuts: $name keeps a cell that is not a gate: $line"
      }
    }
  }
  close $handle

  # Each net takes the union of the input ports behind its gate, found depth first.
  set paths [dict create]
  foreach output $outputs {
    set stack [list $output]
    set open [dict create]
    while {[llength $stack] > 0} {
      set net [lindex $stack end]
      if {[dict exists $sources $net]} {
        set stack [lrange $stack 0 end-1]
        continue
      }
      if {![dict exists $drivers $net]} {
        dict set sources $net {}
        set stack [lrange $stack 0 end-1]
        continue
      }
      set pending {}
      foreach input [dict get $drivers $net] {
        if {![dict exists $sources $input]} {
          lappend pending $input
        }
      }
      if {[llength $pending] > 0} {
        if {[dict exists $open $net]} {
          error "cuts: $name has a combinational loop through $net"
        }
        dict set open $net 1
        lappend stack {*}$pending
        continue
      }
      set ports {}
      foreach input [dict get $drivers $net] {
        lappend ports {*}[dict get $sources $input]
      }
      dict set sources $net [lsort -unique $ports]
      set stack [lrange $stack 0 end-1]
    }
    # syn/partition.tcl drops a partition's port that only copies an input port, so the net joins
    # its neighbours outside the partition and is no path of it.
    if {$partition && [dict exists $copies $output]} {
      set input [lindex [dict get $drivers $output] 0]
      if {![dict exists $drivers $input] && [llength [dict get $sources $input]] == 1} {
        continue
      }
    }
    regsub {\[\d+\]$} $output {} port
    foreach source [dict get $sources $output] {
      dict set paths "$name $source $port" 1
    }
  }
  return [dict keys $paths]
}

set found {}
foreach region $regions {
  lassign $region name unit path instances
  build_region $unit $path $instances
  lappend found {*}[through_paths $name $build/cuts_$name.blif [expr {$name ne $unit}]]
}
set found [lsort $found]
set handle [open $build/through_paths.txt w]
puts $handle [join $found "\n"]
close $handle

# LISTED PATHS
# Every path still to be registered is listed in syn/through_paths.txt under a comment that gives
# its reason. A path found and not listed fails, and so does one listed and no longer found.
set listed {}
set reason ""
set handle [open syn/through_paths.txt]
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] eq ""} {
    set reason ""
  } elseif {[string index $line 0] eq "#"} {
    append reason $line
  } elseif {$reason eq ""} {
    error "cuts: no reason above the listed path $line"
  } else {
    lappend listed [join [regexp -all -inline {\S+} $line]]
  }
}
close $handle

set failures 0
foreach path $found {
  if {$path ni $listed} {
    puts "path not listed: $path"
    incr failures
  }
}
foreach path $listed {
  if {$path ni $found} {
    puts "listed path not found: $path"
    incr failures
  }
}
log "cuts: [llength $found] paths from an input straight to an output, [llength $listed] listed"
if {$failures > 0} {
  error "cuts: $failures paths differ from syn/through_paths.txt, the paths found are in $build/through_paths.txt"
}
