# =============================================================================
# corners.tcl : worst slack per corner and unrouted nets after layout
# =============================================================================

set file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $file w]
close $channel

# Slack per corner
foreach corner $::env(CORNERS) {
  set channel [open $file a]
  puts $channel "corner $corner"
  close $channel
  report_worst_slack -max -corner $corner -digits 1 >> $file
  report_worst_slack -min -corner $corner -digits 1 >> $file
}

# Routing
# A signal net with more than one connection and no wire is unrouted.
set nets     0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set ends [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$ends < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $file a]
puts $channel "signal nets $nets"
puts $channel "unrouted nets $unrouted"
close $channel
