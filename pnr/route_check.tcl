# Signal and clock nets with two or more pins and no wire, for the report check
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
set report [open $::env(REPORTS_DIR)/6_route_check.rpt w]
puts $report "nets $nets"
puts $report "unrouted $unrouted"
close $report
