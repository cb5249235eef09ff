# Sign-off figures of the routed design

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Time each corner
foreach corner $::env(CORNERS) {
  puts "signoff: timing corner $corner"
  set setup_worst [worst_slack -max -corner $corner]
  set setup_total [total_negative_slack -max -corner $corner]
  set hold_worst [worst_slack -min -corner $corner]
  set hold_total [total_negative_slack -min -corner $corner]
  puts $signoff [format "corner %s setup_worst %.2f setup_total %.2f hold_worst %.2f hold_total %.2f" \
    $corner $setup_worst $setup_total $hold_worst $hold_total]
}

# Count signal nets without wires
puts "signoff: checking that every net is routed"
set block [ord::get_db_block]
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  } else {
    puts "signoff: unrouted net [$net getName]"
  }
}
puts $signoff "nets $needed routed $routed unrouted [expr {$needed - $routed}]"

puts $signoff "end"
close $signoff
puts "signoff: wrote $signoff_file"
