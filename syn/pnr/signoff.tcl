# Sign-off summary

# Report setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts "signoff: $corner setup slack [format %.1f $setup] ps, hold slack [format %.1f $hold] ps"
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

# Check the wires for opens
puts "signoff: [check_wiring] wiring faults"
