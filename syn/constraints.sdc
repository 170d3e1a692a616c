# CLOCK
# ASAP7 Liberty times are in picoseconds, so 2083 is the 480 MHz period.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# NEIGHBOUR FLOPS
# Every neighbour of the block (framer, interconnect, interrupt controller, reset synchronizer)
# launches and captures on clk with flops of the same library. At the fast corner a DFFHQNx1
# switches 32 ps after its clock and needs at most 16 ps of hold, and we allow 15 ps of skew
# between the two clock trees. An input can therefore change 17 ps after the edge at the earliest,
# and an output must hold for 31 ps after it.
set launch_min 32
set capture_hold 16
set clock_skew 15
set input_min [expr {$launch_min - $clock_skew}]
set output_min [expr {-($capture_hold + $clock_skew)}]

# CLOCK REFERENCE
# The neighbour's flops sit at the end of a clock tree as deep as this block's own, so port delays are
# taken from the clock at one of the block's flops. After clock tree synthesis the two insertion delays
# then cancel at each corner instead of landing on the hold side of every input.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

proc port_delays {ports input_max output_max} {
  global input_min output_min reference
  set options {}
  if {$reference ne ""} {
    set options [list -reference_pin $reference]
  }
  set inputs [get_ports -quiet $ports -filter "direction == input"]
  set outputs [get_ports -quiet $ports -filter "direction == output"]
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk {*}$options -max $input_max $inputs
    set_input_delay -clock clk {*}$options -min $input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk {*}$options -max $output_max $outputs
    set_output_delay -clock clk {*}$options -min $output_min $outputs
  }
}

# UNIT PORTS
# A unit or partition laid out alone meets another one at every data port, and the two sides of each
# cut share one period. The driver must settle its output by half the period and the receiver has the
# other half to its flop. Neither side can take less, because outputs decoded in logic and inputs
# that feed logic are both common. A path straight from an input to an output is left no time and
# fails, so it must be registered on one side.
set cut_share 0.5
set data_inputs [all_inputs -no_clocks]
port_delays [concat $data_inputs [all_outputs]] [expr {$cut_share * $clk_period}] \
  [expr {(1 - $cut_share) * $clk_period}]

# TOP-LEVEL PORTS
# Reset comes straight from a synchronizer flop, so most of the period is left for the reset tree.
port_delays {rst_n} [expr {0.15 * $clk_period}] 0

# The interconnect decodes and multiplexes on its side of the AXI4-Lite port, and the interrupt
# controller samples irq behind its own mask logic.
port_delays {s_axi_* irq} [expr {0.35 * $clk_period}] [expr {0.35 * $clk_period}]

# The framer registers ticks, reports, usage and grants at its edge, except gnt_tready, which
# comes from the fill level of its list FIFO.
port_delays {tick_* rpt_* usg_* gnt_tvalid gnt_tdata gnt_tlast gnt_tuser} \
  [expr {0.25 * $clk_period}] [expr {0.25 * $clk_period}]
port_delays {gnt_tready} [expr {0.35 * $clk_period}] 0

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
