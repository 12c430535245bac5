# Cells and flip-flops of the peeler alone, mapped as syn/units.tcl maps the flow's design
yosys -import

set root $::env(MQ_ROOT)
set out $::env(AREA_DIR)
set files [lsearch -all -inline -not -glob [split [string trim [exec cat $root/dv/unit/peeler/files.f]] "\n"] {[+d]*}]
set paths {}
foreach file $files {
  lappend paths $root/$file
}
read_slang -I $root/rtl --top mq_peeler -G D_MAX=$::env(D_MAX) -G LSX=$::env(LSX) --keep-hierarchy {*}$paths
foreach lib $::env(LIB_FILES) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
hierarchy -check -top mq_peeler

# Register bits by name, before mapping
yosys proc -noopt
opt_clean
write_json $out/registers.json

# Keep every sub-module instance as a unit of its own
set units [lsearch -all -inline -regexp [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {mq_peeler_}]
foreach unit $units {
  setattr -mod -set keep_hierarchy 1 $unit
}
flatten

source $root/syn/map.tcl
mq_map mq_peeler $out/abc.constr

proc count {selection} {
  set list [string trim [tee -q -s result.string select -list {*}$selection]]
  if {$list eq ""} {
    return 0
  }
  return [llength [split $list "\n"]]
}
set modules [concat [list mq_peeler] [lsort $units]]
set table [open $out/units.txt w]
puts $table [format "%-32s %8s %8s" module cells flops]
set total_cells 0
set total_flops 0
foreach module $modules {
  set cells [count "=$module/t:*_ASAP7_*"]
  set flops [count "=$module/t:DFF*_ASAP7_*"]
  set total_cells [expr {$total_cells + $cells}]
  set total_flops [expr {$total_flops + $flops}]
  puts $table [format "%-32s %8d %8d" $module $cells $flops]
}
puts $table [format "%-32s %8d %8d" total $total_cells $total_flops]
close $table
