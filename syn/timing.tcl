# Setup timing of the synthesized netlist before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# rst_n reaches every register on one unbuffered net until placement buffers
# it, so its load would swamp the figures. Its paths are timed in the layout.
set_false_path -from [get_ports rst_n]

set corner WC
set report_file $::env(REPORTS_DIR)/1_timing.rpt
set scene [sta::find_scene $corner]

# Worst path
report_checks -path_delay max -corner $corner -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1 > $report_file
report_checks -path_delay max -corner $corner -group_path_count 10 -format end -digits 1 >> $report_file

# Figures
set worst [sta::format_time [sta::worst_slack_scene $scene max] 1]
set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]
set failing [sta::endpoint_violation_count max]
set summary "corner $corner setup worst slack $worst ps, total negative slack $total ps, $failing failing endpoints"
set channel [open $report_file a]
puts $channel $summary
close $channel
puts $summary
