# Standard cells per unit of the flow's design, run by make synth after the flow's synthesis
yosys -import

read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
hierarchy -check -top $::env(DESIGN_NAME)

# Keep every instance of mq_decoder (the lsx merge controller too) as one module and flatten the rest into it
set units [lsearch -all -inline -regexp [split [tee -q -s result.string select -list-mod *] "\n"] \
  {\$[^.]+\.decoder(\.g_merge)?(\.[^.]+)?$}]
foreach unit $units {
  setattr -mod -set keep_hierarchy 1 $unit
}
flatten

# Mapping as in the flow
source [file join [file dirname [info script]] map.tcl]
set lib_args [mq_map $::env(DESIGN_NAME) $::env(OBJECTS_DIR)/units_abc.constr]
tee -q -o $::env(REPORTS_DIR)/synth_units.txt stat {*}$lib_args

# Table
proc count {selection} {
  return [llength [split [string trim [tee -q -s result.string select -list {*}$selection]] "\n"]]
}
puts [format "%-16s %8s %8s" unit cells flops]
set total 0
foreach unit [lsort $units] {
  set cells [count "=$unit/t:*_ASAP7_*"]
  set flops [count "=$unit/t:DFF*_ASAP7_*"]
  set total [expr {$total + $cells}]
  puts [format "%-16s %8d %8d" [lindex [split $unit .] end] $cells $flops]
}
puts [format "%-16s %8d" total $total]
