# Sign-off figures of a finished layout, written to signoff.txt beside the flow's reports

set signoff_file [file join $::env(REPORTS_DIR) signoff.txt]
set out [open $signoff_file w]

# Cells, less fill and tap cells
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}
set die [$block getDieArea]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area_um2 %.1f" $area]
puts $out [format "die_um %.1f x %.1f" [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]

# Violations left by the detailed router, and those of a fresh check of the
# finished layout with its fill. A clean report is empty, so every line that
# is not blank counts, and a report that changes its form still fails.
proc report_counts {path} {
  set lines 0
  set violations 0
  set handle [open $path r]
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {$line ne ""} {
      incr lines
    }
    if {[string match "violation type:*" $line]} {
      incr violations
    }
  }
  close $handle
  return [list $lines $violations]
}

lassign [report_counts [file join $::env(REPORTS_DIR) 5_route_drc.rpt]] drc_lines drc_count
puts $out "route_drc $drc_count"
puts $out "route_drc_report_lines $drc_lines"

set final_drc_report [file join $::env(REPORTS_DIR) 6_final_drc.rpt]
file delete $final_drc_report
drt::check_drc -output_file $final_drc_report
puts $out "final_drc_report_lines [lindex [report_counts $final_drc_report] 0]"

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"

# Ports other than clocks that lack a minimum or a maximum delay
set sdc_file [file join $::env(REPORTS_DIR) signoff.sdc]
write_sdc $sdc_file
set sdc [open $sdc_file r]
set clock_ports {}
while {[gets $sdc line] >= 0} {
  if {[regexp {^create_clock .*\[get_ports \{([^\}]+)\}\]} $line -> port]} {
    lappend clock_ports $port
  } elseif {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^\}]+)\}\]} $line -> direction bound port]} {
    set port_delay($port,$bound) 1
  }
}
close $sdc
set unconstrained {}
foreach bterm [$block getBTerms] {
  set port [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $port in $clock_ports} {
    continue
  }
  if {![info exists port_delay($port,min)] || ![info exists port_delay($port,max)]} {
    lappend unconstrained $port
  }
}
puts $out "ports_without_min_max [llength $unconstrained] [lrange $unconstrained 0 9]"

# Clock periods, in ps
foreach clock [all_clocks] {
  puts $out [format "clock_period_ps_%s %.1f" [get_name $clock] [expr {[$clock period] * 1e12}]]
}

# Setup at the slow corner, hold at the fast one, in ps
proc scene_slack {out scene min_max label} {
  set handle [sta::find_scene $scene]
  set worst [expr {[sta::worst_slack_scene $handle $min_max] * 1e12}]
  set total [expr {[sta::total_negative_slack_scene_cmd $handle $min_max] * 1e12}]
  puts $out [format "%s_%s_wns_ps %.1f" $label $scene $worst]
  puts $out [format "%s_%s_tns_ps %.1f" $label $scene $total]
}
foreach scene {WC BC} {
  scene_slack $out $scene max setup
  scene_slack $out $scene min hold
}

close $out
puts "sign-off figures written to $signoff_file"
