# Unit sign-off figures

set unit_report [file join $::env(REPORTS_DIR) 6_unit.rpt]
set handle [open $unit_report w]
close $handle

# Report the worst setup and hold path of each group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $unit_report a]
    puts $handle "section $corner $check"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack \
      -digits 1 >> $unit_report
  }
}

# Count signal nets with two or more pins that carry no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $unit_report a]
puts $handle "section routing"
puts $handle "unrouted nets $unrouted"
close $handle
