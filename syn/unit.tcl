# Standard cells of one unit of the flow's design, mapped as syn/units.tcl maps them
yosys -import

read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
hierarchy -check -top $::env(DESIGN_NAME)

# The unit as top, its own instances kept for the breakdown
set modules [split [tee -q -s result.string select -list-mod *] "\n"]
set top [lsearch -inline -regexp $modules "\\\$\[^.\]+\\.decoder(\\.g_merge)?\\.$::env(MQ_UNIT)\$"]
if {$top eq ""} {
  error "no instance $::env(MQ_UNIT) in mq_decoder"
}
hierarchy -top $top
set parts [lsearch -all -inline -regexp [split [tee -q -s result.string select -list-mod *] "\n"] \
  "\\.$::env(MQ_UNIT)\\.\[^.\]+\$"]
set parts [lsearch -all -inline -not -regexp $parts {^mq_ram_}]
if {[info exists ::env(MQ_UNIT_FLAT)] && $::env(MQ_UNIT_FLAT)} {
  set parts {}
}
foreach part $parts {
  setattr -mod -set keep_hierarchy 1 $part
}
flatten

# Mapping as in the flow
source [file join [file dirname [info script]] map.tcl]
set lib_args [mq_map $top $::env(OBJECTS_DIR)/unit_abc.constr]
tee -q -o $::env(REPORTS_DIR)/synth_$::env(MQ_UNIT).txt stat {*}$lib_args

# Table, the unit's own logic first and then each kept instance
proc count {selection} {
  set list [string trim [tee -q -s result.string select -list {*}$selection]]
  if {$list eq ""} {
    return 0
  }
  return [llength [split $list "\n"]]
}
puts [format "%-20s %8s %8s" part cells flops]
set total [count "=$top/t:*_ASAP7_*"]
puts [format "%-20s %8d %8d" $::env(MQ_UNIT) $total [count "=$top/t:DFF*_ASAP7_*"]]
foreach part [lsort $parts] {
  set cells [count "=$part/t:*_ASAP7_*"]
  set total [expr {$total + $cells}]
  puts [format "%-20s %8d %8d" [lindex [split $part .] end] $cells [count "=$part/t:DFF*_ASAP7_*"]]
}
puts [format "%-20s %8d" total $total]
