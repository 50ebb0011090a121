# Worst slack at each corner

# Name the report after the step that sources this hook
set corner_step layout
for {set level 1} {$level <= [info level]} {incr level} {
  set call [info level $level]
  if {[lindex $call 0] eq "source_step_tcl"} {
    set corner_step [string tolower [lindex $call 2]]
  }
}
set corner_report $::env(REPORTS_DIR)/corner_slack_$corner_step.rpt
set handle [open $corner_report w]
close $handle

# Write the worst setup and hold endpoint of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $corner_report a]
    puts $handle "corner $corner: worst $check endpoint"
    close $handle
    report_checks -path_delay $delay -corner $corner -format end >> $corner_report
  }
}

set handle [open $corner_report r]
puts [read $handle]
close $handle
