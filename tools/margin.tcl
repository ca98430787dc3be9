# Timing margin of one module: synthesis for speed under the project's
# constraints, then the worst slack at the constrained period and every
# endpoint with less than the margin to spare. Arguments: top, margin in ps,
# the constraints, the libraries, then the RTL files and +incdir+ folders.
set top [lindex $argv 0]
set margin [lindex $argv 1]
set sdc [lindex $argv 2]
set libs {}
set files {}
set include_dirs {}
foreach word [lrange $argv 3 end] {
  if {[string match *.lib* $word]} {
    lappend libs $word
  } elseif {[string match +incdir+* $word]} {
    lappend include_dirs -include [string range $word 8 end]
  } else {
    lappend files $word
  }
}
foreach lib $libs {
  read_liberty $lib
}
read_rtl -top $top {*}$include_dirs {*}$files
# The constraints of synthesis, whose sources are read beside them
read_sdc -read_dir [file dirname $sdc] $sdc

# Count the load of a signal that reaches four or more data pins and buffer
# it where time asks. By default such a net is left to layout and timed with
# one cell driving every pin, so a shared memory address reads several
# nanoseconds late.
set_layout_estimate -figures {pin_trees 4}
synthesize -goal speed

report_worst_slack -as_given
report_checks -path_count 100000 -format end -slack_max $margin -as_given
