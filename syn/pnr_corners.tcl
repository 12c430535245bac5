# Setup and hold at every corner and the unrouted nets of the finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The flow's final report extracts 6_final.spef where the platform has RCX
# rules and falls back to global-route estimates otherwise, and so do we.
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}

set channel [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Timing per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $delay] 1]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $delay] 1]
    puts $channel "corner $corner $check worst slack $worst total negative slack $total"
  }
}

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets $unrouted"
close $channel
