# kieserite-PSD timing constraints, in the picoseconds of the ASAP7 libraries

set clock_period 2000
set input_max 400
set input_min 50
set output_max 400
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays count from the clock edge at a register of this unit, not from
# the edge at its clock port. In the block every unit hangs off one balanced
# tree, so the register that drives an input port, or takes an output, sees
# its clock as late as the registers here do. Timed against the bare clock
# port, kp_hist, whose 128 macros spread its tree over a 1.2 mm die with about
# 1 ns of insertion delay, met the 50 ps minimum input delay only through
# chains of some 30 hold buffers, which then cost the same ports their setup.
# The reference pin is timed at each corner on its own. Before the clock tree
# is built the clock is ideal and the delays read as before.
set reference_pin [lindex [all_registers -clock_pins] 0]

# Every port but the clock has a minimum and a maximum delay
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference_pin -max $input_max $inputs
set_input_delay -clock clk -reference_pin $reference_pin -min $input_min $inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $output_min [all_outputs]

# pps comes from a timing receiver with no relation to clk and enters through
# the two-flop synchronizer, so no path from it is timed. A unit laid out on
# its own has no pps port.
set pps_port [get_ports -quiet pps]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}
