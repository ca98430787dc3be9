# Port-to-port paths of a synthesized unit, against the port classes of the constraints

foreach library $::env(KP_LIBS) {
  read_liberty $library
}
read_verilog $::env(KP_NETLIST)
link_design $::env(DESIGN_NAME)
source syn/constraints.sdc

# Classes that may sit on a path through the unit, and inputs whose paths to
# other units are false paths
set through_classes {pin_in pin_out reset_in read_in request_in handshake_in response_in response_out static_in}
set untimed_classes {reset_in static_in}

proc bus_of {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  return $bus
}

set paths [dict create]
foreach input [all_inputs -no_clocks] {
  foreach pin [get_fanout -from $input -endpoints_only -flat] {
    if {[sta::Pin_is_top_level_port $pin]} {
      dict set paths [list [bus_of $input] [bus_of $pin]] 1
    }
  }
}

set faults 0
foreach path [lsort [dict keys $paths]] {
  lassign $path from to
  set from_class $port_class($from)
  set to_class $port_class($to)
  puts "$::env(DESIGN_NAME): $from ($from_class) -> $to ($to_class)"
  if {$from_class ni $through_classes} {
    puts "$::env(DESIGN_NAME): $from is on a path to $to but in class $from_class"
    incr faults
  }
  if {$to_class ni $through_classes && $from_class ni $untimed_classes} {
    puts "$::env(DESIGN_NAME): $to is on a path from $from but in class $to_class"
    incr faults
  }
}
puts "$::env(DESIGN_NAME): [dict size $paths] port-to-port paths, $faults ports outside the classes for them"
if {$faults > 0} {
  exit 1
}
