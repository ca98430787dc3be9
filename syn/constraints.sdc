# kieserite-PSD timing constraints, in the picoseconds and femtofarads of the ASAP7 libraries

set clock_period 2000

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
#
# The block is laid out unit by unit, so a path between two units is timed in
# two halves, each against its own port delay. The halves must add up to the
# period: a receiver's input delay is at least the period less its driver's
# output delay, plus up to 150 ps of wire and top-level glue between them. The
# minimum delays mirror each other in the same way, so that the 25 ps a
# receiver counts on for hold is what its driver keeps at its port. Pins of the
# block itself face the SoC and keep 400 ps both ways.
#
# Times are from the clock edge. An output must have settled at its port by
# the period less its output delay, and an input settles at its input delay.
# Each unit's own check also takes the 50 ps of uncertainty off its share.
#
#   pin_in, pin_out            pins of the block, toward the SoC
#   reset_in                   rst_n, a pin of the block
#   reg_out, reg_in            a registered output and its receivers
#   early_out, early_in        a registered output for receivers with deep logic behind it
#   late_out, late_in          a registered output whose receivers have room
#   request_out, request_in    the address, write and data of a register access
#   response_out, response_in  the answer to a register access or to a handshake
#   handshake_out, handshake_in  a request that another unit answers in the same cycle
#   read_in                    a registered source that a unit reads through to an output
#   static_in                  a setting that only changes while the unit is idle
#
#   class          port    max    min  settles
set port_budgets {
  pin_in         input    400     50    400
  pin_out        output   400     50   1600
  reset_in       input    400     50    400
  reg_out        output  1450    -25    550
  reg_in         input    700     25    700
  early_out      output  1600    -25    400
  early_in       input    550     25    550
  late_out       output  1150    -25    850
  late_in        input   1000     25   1000
  request_out    output  1400    -25    600
  request_in     input    750     25    750
  response_out   output   950    -25   1050
  response_in    input   1200     25   1200
  handshake_out  output  1350    -25    650
  handshake_in   input    800     25    800
  read_in        input    700     25    700
  static_in      input    700     25    700
}

# Chains between units, each adding up to the period:
#
#   A registered output to a register of another unit:
#     550 driver + 150 wire + 1300 receiver = 2000
#   kp_csr address, write and data to the registers of a unit:
#     600 kp_csr + 150 wire + 1250 unit = 2000
#   A unit's register read out to s_reg_rdata, and through kp_csr to
#   s_apb_prdata and the SoC:
#     1050 unit + 150 wire + 400 kp_csr + 400 SoC = 2000
#   kp_csr ch_status and the other sources it reads through to s_apb_prdata:
#     550 driver + 150 wire + 900 kp_csr + 400 SoC = 2000
#   kp_channel slot_busy, ORed at the top, through kp_led to s_reg_error and
#   through kp_csr to s_apb_pslverr (also kp_csr run through kp_led):
#     550 kp_channel + 150 wire + 350 kp_led + 150 wire + 400 kp_csr + 400 SoC = 2000
#   kp_tree fit_host_valid through kp_channel to fit_host_ready, and kp_csr
#   ch_cfg_pending through kp_channel to cfg_take at kp_csr and kp_wave:
#     650 driver + 150 wire + 250 kp_channel + 150 wire + 800 receiver = 2000
#   kp_csr m_*_reg_valid to the registers of kp_led, kp_rob slot_release and
#   kp_channel slot_close to the leaf sums of kp_tree (slot_cancel is
#   slot_close gated at the top):
#     400 driver + 150 wire + 1450 receiver = 2000
#   kp_hist cleared to the interrupt status of kp_csr, the trace data of
#   kp_wave, read out of its buffers, to kp_dma, and the status clears that
#   kp_csr decodes from a register write to kp_channel:
#     850 driver + 150 wire + 1000 receiver = 2000
#
# Three kinds of path through a unit are timing exceptions, set at the end:
#
#   The address, write and data of a register access go through a unit to its
#   read data and error over two cycles. kp_csr holds them from the first
#   cycle of the access to its last, and every unit gates its answer with a
#   busy register that is set at the earliest in the second cycle. The bound
#   checker kp_reg_timing_checker asserts both on every unit in every test.
#   rst_n gates the valid and ready outputs of several units (kp_csr
#   m_*_reg_valid, kp_dma s_rec_ready) so that no port takes a transfer in
#   reset. The unit that reads them is reset by the same rst_n in the same
#   cycle, and after reset the registers behind the gate hold their reset
#   values, so no path from rst_n through the gate to another unit is live.
#   Paths from rst_n to the pins of the block stay timed.
#   kp_led scale picks the scaled or the raw features and close at the
#   outputs of kp_channel. kp_led refuses a change of it while run is set or
#   any slot is held, so no slot is busy when it changes.

# Port classes of each unit, first match on the port's name without its index.
# A port that no pattern matches is a registered input or output.
set register_ports {
  s_reg_valid early_in
  s_reg_addr request_in  s_reg_write request_in  s_reg_wdata request_in
  s_reg_ready response_out  s_reg_rdata response_out  s_reg_error response_out
}
set unit_ports [dict create]
dict set unit_ports kp_top {
  rst_n reset_in  * pin
}
dict set unit_ports kp_csr {
  pps pin  s_apb_* pin  irq pin
  m_*_reg_valid early_out
  m_*_reg_addr request_out  m_*_reg_write request_out  m_*_reg_wdata request_out
  m_*_reg_ready response_in  m_*_reg_rdata response_in  m_*_reg_error response_in
  ch_baseline read_in  ch_status read_in  class_latency_max read_in  rob_occupancy read_in
  ch_cfg_pending handshake_out  ch_cfg_take response_in  irq_set late_in
  ch_status_clear late_out
}
dict set unit_ports kp_channel {
  s_adc_* pin
  cfg_pending handshake_in  cfg_take response_out
  host_valid handshake_in  host_write handshake_in  host_clear handshake_in  host_ready response_out
  scale static_in  slot_close early_out  status_clear late_in
}
dict set unit_ports kp_tree [concat $register_ports {
  fit_host_valid handshake_out  fit_host_write handshake_out  fit_host_clear handshake_out
  fit_host_ready response_in
  slot_close early_in  slot_cancel early_in  slot_release early_in
}]
dict set unit_ports kp_rob {
  slot_release early_out
}
dict set unit_ports kp_dma [concat $register_ports {
  m_axi_* pin  s_trc_data late_in  s_trc_last late_in
}]
dict set unit_ports kp_rate $register_ports
dict set unit_ports kp_hist [concat $register_ports {
  cleared late_out
}]
dict set unit_ports kp_wave [concat $register_ports {
  s_adc_* pin  m_trc_data late_out  m_trc_last late_out  cfg_take response_in
}]
dict set unit_ports kp_coinc $register_ports
dict set unit_ports kp_led [concat $register_ports {
  led_fire pin  run read_in  slot_held read_in
}]

# The unit being laid out; synthesis of the whole block sees only its pins
set design kp_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
set class_patterns {rst_n reset_in}
if {[dict exists $unit_ports $design]} {
  set class_patterns [concat [dict get $unit_ports $design] $class_patterns]
}

# Class of every port bit but the clock; pin stands for pin_in or pin_out
array unset port_class
array unset class_members
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set direction [get_property $port direction]
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} bus
  set class [expr {$direction eq "input" ? "reg_in" : "reg_out"}]
  foreach {pattern named} $class_patterns {
    if {[string match $pattern $bus]} {
      set class $named
      if {$class eq "pin"} {
        set class [expr {$direction eq "input" ? "pin_in" : "pin_out"}]
      }
      break
    }
  }
  set port_class($bus) $class
  lappend class_members($class) $port
}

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

foreach {class port_kind max_delay min_delay settles} $port_budgets {
  if {![info exists class_members($class)]} {
    continue
  }
  set ports $class_members($class)
  if {$port_kind eq "input"} {
    set_input_delay -clock clk -reference_pin $reference_pin -max $max_delay $ports
    set_input_delay -clock clk -reference_pin $reference_pin -min $min_delay $ports
  } else {
    set_output_delay -clock clk -reference_pin $reference_pin -max $max_delay $ports
    set_output_delay -clock clk -reference_pin $reference_pin -min $min_delay $ports
  }
}

# Drive and load of every port, as one small cell of a neighbour would give
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3 [all_outputs]

# pps comes from a timing receiver with no relation to clk and enters through
# the two-flop synchronizer, so no path from it is timed. A unit laid out on
# its own has no pps port.
set pps_port [get_ports -quiet pps]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}

# Exceptions on paths through the unit, for the reasons given with the chains
set unit_outputs {}
foreach class {reg_out early_out late_out request_out response_out handshake_out} {
  if {[info exists class_members($class)]} {
    set unit_outputs [concat $unit_outputs $class_members($class)]
  }
}
if {[info exists class_members(request_in)] && [info exists class_members(response_out)]} {
  set_multicycle_path 2 -setup -from $class_members(request_in) -to $class_members(response_out)
  set_multicycle_path 1 -hold -from $class_members(request_in) -to $class_members(response_out)
}
if {[info exists class_members(reset_in)] && [llength $unit_outputs] > 0} {
  set_false_path -from $class_members(reset_in) -to $unit_outputs
}
if {[info exists class_members(static_in)]} {
  set_false_path -from $class_members(static_in) -to [all_outputs]
}
