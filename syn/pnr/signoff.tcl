# Sign-off summary

set failures {}

# Report clock insertion delay and setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  report_clock_latency -clocks clk -scenes $corner -digits 1
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts "signoff: $corner setup slack [format %.1f $setup] ps, hold slack [format %.1f $hold] ps"
  if {$setup < 0 || $hold < 0} { lappend failures "negative slack at $corner" }
}

# Count signal nets that have pins to join but no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "signoff: $unrouted of $signal_nets signal nets unrouted"
if {$unrouted > 0} { lappend failures "unrouted nets" }

# Let the database check the routing of every net
if {![design_is_routed -verbose]} {
  puts "signoff: the database reports unrouted nets"
  lappend failures "design not routed"
}

# Count the router's design rule violations
set drc_file [open [file join $::env(REPORTS_DIR) 5_route_drc.rpt]]
set drc_count [regexp -all -line {^\s*violation type} [read $drc_file]]
close $drc_file
puts "signoff: $drc_count router design rule violations"
if {$drc_count > 0} { lappend failures "router design rule violations" }

# Fail the step on any missed target
if {[llength $failures] > 0} {
  error "signoff: [join $failures {, }]"
}
puts "signoff: all targets met"
