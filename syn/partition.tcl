yosys -import

set unit $::env(SGN_UNIT)
set name $::env(SGN_PARTITION_NAME)
set instance $::env(SGN_PARTITION)

# UNIT NETLIST
# Library cells stay unknown modules, because only the unit's own modules are cut here.
read_verilog $::env(SGN_UNIT_NETLIST)
hierarchy -top $unit

proc instance_module {unit instance} {
  set modules [tee -q -s result.string select -list-mod $unit/c:$instance %M]
  if {[llength $modules] != 1} {
    error "partition: $unit has no instance $instance"
  }
  return [lindex $modules 0]
}

# ONE INSTANCE
if {$instance ne "rest"} {
  set module [instance_module $unit $instance]
  hierarchy -top $module
  yosys rename $module $name
  write_verilog -noattr $::env(SGN_PARTITION_NETLIST)
  return
}

# REST OF THE UNIT
# Every connection to a partition instance becomes a port named after its pin (u_held.clk), and the
# instance is removed, so the rest holds every cell of the unit that no partition holds.
foreach other $::env(SGN_INSTANCES) {
  instance_module $unit $other
  expose -evert $unit/c:$other
}
hierarchy -top $unit
yosys rename $unit $name
write_verilog -noattr $::env(SGN_PARTITION_NETLIST)
