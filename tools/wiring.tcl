# Opens, dead ends, rings and joints in the wiring of a finished layout, by
# laypnr's own check on the metal alone, written as one figure for the judge

read_db $::env(KP_ODB)
set faults [check_wiring]
set out [open $::env(KP_OUT) w]
puts $out "wiring_faults $faults"
close $out
