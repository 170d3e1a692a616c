# Depth counts the cells that a path passes through after its launch point.
proc path_line {path_end} {
  set points [get_property $path_end points]
  set launch [get_property [lindex $points 0] pin]
  set launch_cell ""
  if {![$launch is_top_level_port]} {
    set launch_cell [get_full_name [$launch instance]]
  }
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"
        && [get_full_name [$pin instance]] ne $launch_cell} {
      incr depth
    }
  }
  return [format "%9.1f  %5d  %s -> %s" [get_property $path_end slack] $depth \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
}
