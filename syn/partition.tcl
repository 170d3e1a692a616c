yosys -import

set unit $::env(SGN_UNIT)
set name $::env(SGN_PARTITION_NAME)
set partition $::env(SGN_PARTITION)
set instances $::env(SGN_INSTANCES)

# UNIT NETLIST
# Library cells stay unknown modules, because only the unit's own modules are cut here.
read_verilog $::env(SGN_UNIT_NETLIST)
hierarchy -top $unit

proc instance_module {module instance} {
  set modules [tee -q -s result.string select -list-mod $module/c:$instance %M]
  if {[llength $modules] != 1} {
    error "partition: $module has no instance $instance"
  }
  return [lindex $modules 0]
}

# An instance path (u_ingest/u_take) names one instance in each module below the unit.
proc path_module {unit path} {
  set module $unit
  foreach instance [split $path /] {
    set module [instance_module $module $instance]
  }
  return $module
}

# KEPT MODULES
# A dotted name (u_post.u_post_low) is an instance of a module that synthesis may have kept
# (u_post), which is then flattened into the unit, so that the instances below it are cut like any
# other. Scope cells would reach the netlist as unknown modules, so none are made.
foreach instance $instances {
  set dot [string first . $instance]
  if {$dot < 0 || [string first / $instance] >= 0} {
    continue
  }
  set outer [string range $instance 0 [expr {$dot - 1}]]
  set kept [tee -q -s result.string select -list-mod $unit/c:$outer %M]
  if {[llength $kept] == 1} {
    setattr -mod -unset keep_hierarchy [lindex $kept 0]
    flatten -noscopeinfo $unit/c:$outer
  }
}

# PARTITION AND ITS CUTS
# The rest of the unit has the empty path. A partition loses the partitions nearest below it, each of
# which must be an instance of its own module.
if {$partition eq "rest"} {
  set path ""
} else {
  set path $partition
}
set module [path_module $unit $path]
set cuts {}
foreach instance $instances {
  set below [expr {$path eq "" ? $instance : [string range $instance [string length $path/] end]}]
  if {$path ne "" && ![string match $path/* $instance]} {
    continue
  }
  set nearest 1
  foreach other $instances {
    if {$other ne $instance && [string match $other/* $instance] &&
        ($path eq "" || [string match $path/* $other])} {
      set nearest 0
    }
  }
  if {!$nearest} {
    continue
  }
  if {[string first / $below] >= 0} {
    error "partition: $instance is not an instance of $unit or of a partition above it"
  }
  lappend cuts $below
}

# Every connection to a cut instance becomes a port named after its pin (u_held.req_valid), and the
# instance is removed, so each cell of the unit stays in exactly one partition. The clock pin is left
# unconnected instead, because the partition takes its clock on a port of its own, and an output
# carrying the clock would be timed as data against the output delay of the SDC.
foreach instance $cuts {
  instance_module $module $instance
  expose -evert $module/c:$instance
  delete -port $module/w:$instance.clk
}

hierarchy -top $module
yosys rename $module $name
write_verilog -noattr $::env(SGN_PARTITION_NETLIST)
