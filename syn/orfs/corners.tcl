# =============================================================================
# corners.tcl : worst slack per corner and unrouted nets after layout
# =============================================================================

set file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $file w]
close $channel

# Slack per corner
# A corner without a constrained path gets no slack line, so the check that
# reads this report fails on it.
proc corner_worst {corner delay} {
  set worst ""
  foreach path_end [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set channel [open $file a]
foreach corner $::env(CORNERS) {
  puts $channel "corner $corner"
  foreach {delay name} {max setup min hold} {
    set worst [corner_worst $corner $delay]
    if {$worst ne "" && $worst < 1e20} {
      puts $channel [format "worst %s slack %.1f" $name $worst]
    }
  }
}
close $channel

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
