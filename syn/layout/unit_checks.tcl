set report_file $::env(REPORTS_DIR)/6_unit_checks.rpt
set channel [open $report_file w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel [format "slack %s setup %.4f" $corner $setup]
  puts $channel [format "slack %s hold %.4f" $corner $hold]
}

# WIRING
# A signal net with two or more pins needs a wire. Supply nets are drawn by the grid.
set signal_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} continue
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $channel "nets signal $signal_nets"
puts $channel "nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}

# DIE
set die [[ord::get_db_block] getDieArea]
set width [ord::dbu_to_microns [$die dx]]
set height [ord::dbu_to_microns [$die dy]]
puts $channel [format "die %.2f %.2f" $width $height]
close $channel
