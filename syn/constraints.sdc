# kieserite-PSD timing constraints, in the picoseconds of the ASAP7 libraries

set clock_period 2000
set input_max 400
set input_min 50
set output_max 400
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock has a minimum and a maximum delay
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# pps comes from a timing receiver with no relation to clk and enters through
# the two-flop synchronizer, so no path from it is timed. A unit laid out on
# its own has no pps port.
set pps_port [get_ports -quiet pps]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}
