# Setup timing of the synthesized netlist before placement, after buffering
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set scene [sta::find_scene $corner]
set report_file $::env(REPORTS_DIR)/1_timing.rpt
set period [get_property [get_clocks core_clock] period]
set near_limit [expr {0.1 * $period}]

# Buffering
# Synthesis leaves the nets to macro pins and the reset unbuffered, and the
# flow buffers them only after placement. We run the resizer's pre-placement
# buffering instead. It splits nets by gain and resizes no cell, so every
# path keeps the logic depth of synthesis. No wire is counted before placement.
set_dont_use $::env(DONT_USE_CELLS)
set cells_before [sta::network_leaf_instance_count]
repair_design -pre_placement
set buffers [expr {[sta::network_leaf_instance_count] - $cells_before}]

# First name of the design's hierarchy on a path, from the pins and their nets
proc first_named {pins} {
  foreach pin $pins {
    set names [list [get_full_name $pin]]
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne "" && $net ne "NULL"} {
      lappend names [get_full_name $net]
    }
    foreach name $names {
      if {[string match decoder.* $name]} {
        return $name
      }
    }
  }
  return ""
}

proc unit_of {pins} {
  if {[regexp {^decoder\.(g_merge\.)?([A-Za-z0-9_]+)} [first_named $pins] -> merge unit]} {
    return $unit
  }
  return top
}

proc short_name {pin} {
  regsub {\$_[A-Z0-9_]+_/} [get_full_name $pin] {/} name
  regsub {^decoder\.} $name {} name
  return $name
}

# Worst path
report_checks -path_delay max -corner $corner -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1 > $report_file
report_checks -path_delay max -corner $corner -group_path_count 10 -format end -digits 1 >> $report_file

# Paths within a tenth of the period, one line per end with its logic depth
set ends [find_timing_paths -path_delay max -corner $corner -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max $near_limit -sort_by_slack]
set channel [open $report_file a]
puts $channel "\nEnds with less than [format %.1f $near_limit] ps of slack"
puts $channel [format "%9s %6s %8s  %-16s %-16s %s" slack cells buffers "start unit" "end unit" "start -> end"]
foreach end $ends {
  set path [$end path]
  set finish [$path pin]

  # Pins from the launching clock pin or input port to the end
  set pins [lreverse [$path pins]]
  if {[get_full_name [lindex $pins 0]] eq "clk"} {
    set pins [lrange $pins 1 end]
  }
  set start_cell [get_cells -quiet -of_objects [lindex $pins 0]]
  set logic 0
  set buffered 0
  foreach pin $pins {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {$start_cell ne "" && [get_full_name $cell] eq [get_full_name $start_cell]} {
      continue
    }
    if {[string match BUF* [get_property $cell ref_name]]} {
      incr buffered
    } else {
      incr logic
    }
  }
  set origin [short_name [lindex $pins 0]]
  puts $channel [format "%9s %6d %8d  %-16s %-16s %s -> %s" [sta::format_time [$end slack] 1] $logic $buffered \
    [unit_of $pins] [unit_of [lreverse $pins]] $origin [short_name $finish]]
}

# Figures
set worst [sta::format_time [sta::worst_slack_scene $scene max] 1]
set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]
set failing [sta::endpoint_violation_count max]
set summary "corner $corner setup worst slack $worst ps, total negative slack $total ps, $failing failing endpoints,\
 [llength $ends] ends within [format %.1f $near_limit] ps, $buffers buffers inserted"
puts $channel $summary
close $channel
puts $summary
