# =============================================================================
# sf_sta.tcl : OpenSTA setup and hold check of one netlist
# =============================================================================

set top       $::env(STA_TOP)
set unit      $::env(STA_UNIT)
set out       $::env(STA_OUT)
set corner    $::env(STA_CORNER)
set loop_to   [expr {[info exists ::env(STA_LOOP_TO)]   ? $::env(STA_LOOP_TO)   : ""}]
set loop_from [expr {[info exists ::env(STA_LOOP_FROM)] ? $::env(STA_LOOP_FROM) : ""}]

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(STA_SDC)

# -----------------------------------------------------------------------------
# Path search
# -----------------------------------------------------------------------------
proc pins_matching {pins pattern} {
  set kept {}
  foreach pin $pins {
    if {[regexp -- $pattern [get_full_name $pin]]} {
      lappend kept $pin
    }
  }
  return $kept
}

# Path ends do not survive the next search, so the worst one is returned as
# {slack startpoint endpoint} and is empty when no path exists.
proc worst_path {delay from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return {}
  }
  set worst {}
  foreach path_end [find_timing_paths -path_delay $delay -from $from -to $to \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {[llength $worst] == 0 || $slack < [lindex $worst 0]} {
      set worst [list $slack \
                   [get_full_name [get_property $path_end startpoint]] \
                   [get_full_name [get_property $path_end endpoint]]]
    }
  }
  return $worst
}

proc slack_text {path} {
  if {[llength $path] == 0} {
    return "none"
  }
  if {[lindex $path 0] > 1e20} {
    return "unconstrained"
  }
  return [format "%.1f ps" [lindex $path 0]]
}

proc ends_text {path} {
  if {[llength $path] == 0} {
    return "-"
  }
  return "[lindex $path 1] -> [lindex $path 2]"
}

proc worse {a b} {
  if {[llength $a] == 0} {
    return $b
  }
  if {[llength $b] != 0 && [lindex $b 0] < [lindex $a 0]} {
    return $b
  }
  return $a
}

proc pin_or_port {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] != 0} {
    return $pin
  }
  return [get_ports $name]
}

proc report_path {file title path} {
  set channel [open $file a]
  puts $channel $title
  close $channel
  report_checks -path_delay max -from [pin_or_port [lindex $path 1]] \
    -to [pin_or_port [lindex $path 2]] -fields {fanout cap slew input_pins} \
    -digits 1 >> $file
}

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
set data_in {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_in $port
  }
}
set outputs  [all_outputs]
set reg_clk  [all_registers -clock_pins]
set reg_data [all_registers -data_pins]

set groups {
  in-to-reg  data_in reg_data
  reg-to-out reg_clk outputs
  reg-to-reg reg_clk reg_data
  in-to-out  data_in outputs
}

set lines {}
set all_setup {}
set all_hold  {}
foreach {name from_var to_var} $groups {
  set setup [worst_path max [set $from_var] [set $to_var]]
  lappend lines [format "%-24s %-14s %s" "setup $name" [slack_text $setup] [ends_text $setup]]
  set all_setup [worse $all_setup $setup]
  set all_hold  [worse $all_hold [worst_path min [set $from_var] [set $to_var]]]
}

# -----------------------------------------------------------------------------
# Wakeup-select loop
# -----------------------------------------------------------------------------
set loop {}
if {$loop_to ne ""} {
  set loop_starts $reg_clk
  if {$loop_from ne ""} {
    set loop_starts [pins_matching $reg_clk $loop_from]
  }
  set loop [worst_path max $loop_starts [pins_matching $reg_data $loop_to]]
  if {[llength $loop] == 0} {
    puts "Error: no flop-to-flop path matches the loop patterns '$loop_from' to '$loop_to'"
    exit 1
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
set file $out/report.txt
set report [open $file w]
puts $report "unit                     $unit"
puts $report "top                      $top"
puts $report [format "clock                    %.0f ps" [get_property [get_clocks core_clk] period]]
puts $report "corner                   $corner"
puts $report "cells                    [llength [get_cells *]]"
puts $report "flops                    [llength [all_registers -cells]]"
puts $report "worst setup slack        [slack_text $all_setup]"
puts $report "worst hold slack         [slack_text $all_hold]"
foreach line $lines {
  puts $report $line
}
if {$loop_to ne ""} {
  puts $report [format "%-24s %-14s %s" "wakeup-select loop" [slack_text $loop] [ends_text $loop]]
}
puts $report ""
close $report

if {[llength $all_setup] != 0} {
  report_path $file "worst setup path" $all_setup
}
if {[llength $loop] != 0} {
  report_path $file "worst wakeup-select loop path" $loop
}
report_checks -path_delay max -group_path_count 20 -digits 1 > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/hold_paths.txt
check_setup -verbose > $out/check_setup.txt
exit 0
