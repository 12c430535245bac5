# Technology mapping of the flow's synthesis, shared by the unit tables and the peeler's area script
proc mq_map {top constr} {
  set lib_args {}
  foreach lib $::env(LIB_FILES) {
    lappend lib_args -liberty $lib
  }
  set dont_use_args {}
  foreach cell $::env(DONT_USE_CELLS) {
    lappend dont_use_args -dont_use $cell
  }
  set file [open $constr w]
  puts $file "set_driving_cell $::env(ABC_DRIVER_CELL)\nset_load $::env(ABC_LOAD_IN_FF)"
  close $file

  synth -top $top {*}$::env(SYNTH_ARGS) -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
  techmap -map $::env(LATCH_MAP_FILE)
  dfflibmap {*}$lib_args {*}$dont_use_args
  opt
  setundef -zero
  abc -script $::env(SCRIPTS_DIR)/[expr {$::env(ABC_AREA) ? "abc_area.script" : "abc_speed.script"}] {*}$lib_args {*}$dont_use_args -constr $constr \
    -D [string trim [exec cat $::env(SDC_FILE_CLOCK_PERIOD)]]
  opt_clean -purge
  return $lib_args
}
