# CLOCK
# ASAP7 Liberty times are in picoseconds, so 2083 is the 480 MHz period.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# INPUTS AND OUTPUTS
# Every port faces a neighbour on the same clock (framer, interconnect or, for a unit laid out alone,
# another unit) that launches and captures from flops. The maximum delays give that side 30% of the
# period for its clock-to-output or setup time and the wire across. The minimum input delay of 20 ps is
# below any fast-corner clock-to-output, with no wire. The minimum output delay asks for 50 ps of hold
# at the receiver, which covers its hold time and the clock skew between the two sides.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay -50
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $input_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
