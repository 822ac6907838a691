# =============================================================================
# sf_sta.tcl : OpenSTA setup and hold check of one netlist
# =============================================================================

set top           $::env(STA_TOP)
set unit          $::env(STA_UNIT)
set out           $::env(STA_OUT)
set corner        $::env(STA_CORNER)
set netlist       $::env(STA_NETLIST)
set synth_seconds $::env(STA_SYNTH_SECONDS)
set start_seconds [clock seconds]
set loop_to       [expr {[info exists ::env(STA_LOOP_TO)]   ? $::env(STA_LOOP_TO)   : ""}]
set loop_from     [expr {[info exists ::env(STA_LOOP_FROM)] ? $::env(STA_LOOP_FROM) : ""}]
set loop_side     [expr {[info exists ::env(STA_LOOP_SIDE)] ? $::env(STA_LOOP_SIDE) : ""}]
set chain_name    [expr {[info exists ::env(STA_CHAIN_NAME)] ? $::env(STA_CHAIN_NAME) : ""}]
set chain         [expr {[info exists ::env(STA_CHAIN)]      ? $::env(STA_CHAIN)      : ""}]

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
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

# The netlist keeps the larger modules, so cells are counted at the leaves.
proc leaf_cells {pattern} {
  set leaves {}
  foreach cell [get_cells -hierarchical -quiet $pattern] {
    if {![get_property $cell is_hierarchical]} {
      lappend leaves $cell
    }
  }
  return $leaves
}

# Logic cells on a path, launching flop excluded, and the buffers among them
proc path_depth {path_end} {
  set cells   0
  set buffers 0
  set first   1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set cell_type [get_property [get_cells -of_objects $pin] ref_name]
    if {$first} {
      set first 0
      if {[regexp {^(DFF|DHL|DLL|SDF|ICG)} $cell_type]} {
        continue
      }
    }
    incr cells
    if {[regexp {^(BUF|HB)} $cell_type]} {
      incr buffers
    }
  }
  return [list $cells $buffers]
}

# Path ends do not survive the next search, so the worst one is returned as
# {slack startpoint endpoint cells buffers} and is empty when no path exists.
proc worst_path {delay from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return {}
  }
  set worst {}
  set worst_end {}
  foreach path_end [find_timing_paths -path_delay $delay -from $from -to $to \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {[llength $worst] == 0 || $slack < [lindex $worst 0]} {
      set worst [list $slack \
                   [get_full_name [get_property $path_end startpoint]] \
                   [get_full_name [get_property $path_end endpoint]]]
      set worst_end $path_end
    }
  }
  if {[llength $worst] != 0} {
    lappend worst {*}[path_depth $worst_end]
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

proc depth_text {path} {
  if {[llength $path] < 5} {
    return "-"
  }
  return "[lindex $path 3] cells/[lindex $path 4] buf"
}

proc path_line {name path} {
  return [format "%-24s %-14s %-18s %s" $name [slack_text $path] [depth_text $path] [ends_text $path]]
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
set group_paths {}
set all_setup {}
set all_hold  {}
foreach {name from_var to_var} $groups {
  set setup [worst_path max [set $from_var] [set $to_var]]
  lappend lines [path_line "setup $name" $setup]
  lappend group_paths $name $setup
  set all_setup [worse $all_setup $setup]
  set all_hold  [worse $all_hold [worst_path min [set $from_var] [set $to_var]]]
}

# -----------------------------------------------------------------------------
# Wakeup-select loop
# -----------------------------------------------------------------------------
# Loop ends are grouped by the queue that holds them, named by the instance
# path ahead of the pattern.
set loop {}
set loop_queues {}
if {$loop_to ne ""} {
  set loop_starts $reg_clk
  if {$loop_from ne ""} {
    set loop_starts [pins_matching $reg_clk $loop_from]
  }
  set queue_ends [dict create]
  foreach pin [pins_matching $reg_data $loop_to] {
    set name [get_full_name $pin]
    regexp -indices -- $loop_to $name where
    set queue [string trimright [string range $name 0 [expr {[lindex $where 0] - 1}]] ./]
    dict lappend queue_ends $queue $pin
  }
  foreach queue [lsort [dict keys $queue_ends]] {
    set path [worst_path max $loop_starts [dict get $queue_ends $queue]]
    if {[llength $path] == 0} {
      puts "Error: no loop path ends in queue '$queue'"
      exit 1
    }
    lappend loop_queues $queue $path
    set loop [worse $loop $path]
  }
  if {[llength $loop] == 0} {
    puts "Error: no flop-to-flop path matches the loop patterns '$loop_from' to '$loop_to'"
    exit 1
  }
}

# The same grant also ends at the queue's own entry state
set loop_side_path {}
if {$loop_side ne ""} {
  set loop_side_path [worst_path max $loop_starts [pins_matching $reg_data $loop_side]]
  if {[llength $loop_side_path] == 0} {
    puts "Error: no loop path ends at '$loop_side'"
    exit 1
  }
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------
# Flops are grouped by the top-level instance that holds them. With more than
# one such instance, the worst flop-to-flop path leaving each one for another
# is the path that no unit run can see.
proc top_instance {pin} {
  set name [get_full_name $pin]
  set name [string range $name 0 [expr {[string last / $name] - 1}]]
  set slash [string first / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

set unit_clk  [dict create]
set unit_data [dict create]
foreach pin $reg_clk {
  dict lappend unit_clk [top_instance $pin] $pin
}
foreach pin $reg_data {
  dict lappend unit_data [top_instance $pin] $pin
}
set cross_paths {}
set cross_worst {}
if {[dict size $unit_clk] > 1} {
  foreach instance [lsort [dict keys $unit_clk]] {
    set other_data {}
    dict for {other pins} $unit_data {
      if {$other ne $instance} {
        lappend other_data {*}$pins
      }
    }
    set path [worst_path max [dict get $unit_clk $instance] $other_data]
    lappend cross_paths $instance $path
    set cross_worst [worse $cross_worst $path]
  }
}

# -----------------------------------------------------------------------------
# Named path across units
# -----------------------------------------------------------------------------
# The chain is the instance of the launching flops, the pins of other
# instances that the path passes in order (instance:port prefix), and the
# instance of the capturing flops.
proc instance_pins {instance prefix} {
  set kept {}
  foreach pin [get_pins -quiet -of_objects [get_cells $instance]] {
    set name [get_full_name $pin]
    set port [string map {\\ {}} [string range $name [expr {[string last / $name] + 1}] end]]
    if {[string equal -length [string length $prefix] $prefix $port]} {
      lappend kept $pin
    }
  }
  return $kept
}

set chain_path {}
if {$chain ne ""} {
  if {![dict exists $unit_clk [lindex $chain 0]] || ![dict exists $unit_data [lindex $chain end]]} {
    puts "Error: no flops in [lindex $chain 0] or [lindex $chain end] for the $chain_name path"
    exit 1
  }
  set from [dict get $unit_clk [lindex $chain 0]]
  set to   [dict get $unit_data [lindex $chain end]]
  set through_args {}
  foreach step [lrange $chain 1 end-1] {
    lassign [split $step :] instance prefix
    set pins [instance_pins $instance $prefix]
    if {[llength $pins] == 0} {
      puts "Error: no pin $prefix on $instance for the $chain_name path"
      exit 1
    }
    lappend through_args -through $pins
  }
  foreach path_end [find_timing_paths -path_delay max -from $from {*}$through_args -to $to \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {[llength $chain_path] == 0 || $slack < [lindex $chain_path 0]} {
      set chain_path [list $slack \
                        [get_full_name [get_property $path_end startpoint]] \
                        [get_full_name [get_property $path_end endpoint]] \
                        {*}[path_depth $path_end]]
      set chain_report [list -from $from {*}$through_args -to $to]
    }
  }
  if {[llength $chain_path] == 0} {
    puts "Error: no $chain_name path through [join [lrange $chain 1 end-1] {, }]"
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
set leaves [leaf_cells *]
puts $report "cells                    [llength $leaves]"
puts $report "flops                    [llength [all_registers -cells]]"
puts $report "worst setup slack        [slack_text $all_setup]"
puts $report "worst hold slack         [slack_text $all_hold]"
foreach line $lines {
  puts $report $line
}
if {$loop_to ne ""} {
  puts $report [path_line "wakeup-select loop" $loop]
  foreach {queue path} $loop_queues {
    puts $report [path_line "loop into $queue" $path]
  }
}
if {$loop_side ne ""} {
  puts $report [path_line "loop to entry state" $loop_side_path]
}
# Cells under each top-level instance
set instance_cells [dict create]
foreach cell $leaves {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash > 0} {
    dict incr instance_cells [string range $name 0 [expr {$slash - 1}]]
  }
}
foreach instance [lsort [dict keys $instance_cells]] {
  puts $report [format "%-24s %d" "cells in $instance" [dict get $instance_cells $instance]]
}
foreach {instance path} $cross_paths {
  puts $report [path_line "leaving $instance" $path]
}
if {$chain ne ""} {
  puts $report [path_line "$chain_name path" $chain_path]
}
puts $report "synthesis time           $synth_seconds s"
puts $report "timing time              [expr {[clock seconds] - $start_seconds}] s"
puts $report ""
close $report

if {[llength $all_setup] != 0} {
  report_path $file "worst setup path" $all_setup
}
foreach {name path} $group_paths {
  if {[llength $path] != 0 && [lindex $path 0] < 1e20} {
    report_path $file "worst $name path" $path
  }
}
if {[llength $cross_worst] != 0 && [lindex $cross_worst 0] < 1e20} {
  report_path $file "worst path between units" $cross_worst
}
if {[llength $chain_path] != 0} {
  set channel [open $file a]
  puts $channel "worst $chain_name path"
  close $channel
  report_checks -path_delay max {*}$chain_report -fields {fanout cap slew input_pins} \
    -digits 1 >> $file
}
if {[llength $loop] != 0} {
  report_path $file "worst wakeup-select loop path" $loop
}
if {[llength $loop_side_path] != 0} {
  report_path $file "worst loop path to entry state" $loop_side_path
}
report_checks -path_delay max -group_path_count 20 -digits 1 > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/hold_paths.txt
check_setup -verbose > $out/check_setup.txt
exit 0
