# Standard cells of one unit by module, run by make area with the mapping of syn/units.tcl
yosys -import

read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
hierarchy -check -top $::env(DESIGN_NAME)

# Keep every module, so each one's own cells can be counted, or flatten the
# unit as make synth does when AREA_FLAT is 1
if {[info exists ::env(AREA_FLAT)] && $::env(AREA_FLAT)} {
  flatten
} else {
  setattr -mod -set keep_hierarchy 1 *
}

# Mapping as in the flow
set lib_args {}
foreach lib $::env(LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(DONT_USE_CELLS) {
  lappend dont_use_args -dont_use $cell
}
set constr $::env(OBJECTS_DIR)/area_abc.constr
set file [open $constr w]
puts $file "set_driving_cell $::env(ABC_DRIVER_CELL)\nset_load $::env(ABC_LOAD_IN_FF)"
close $file

synth -top $::env(DESIGN_NAME) {*}$::env(SYNTH_ARGS) -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
techmap -map $::env(LATCH_MAP_FILE)
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
abc -script $::env(SCRIPTS_DIR)/[expr {$::env(ABC_AREA) ? "abc_area.script" : "abc_speed.script"}] {*}$lib_args {*}$dont_use_args -constr $constr \
  -D [string trim [exec cat $::env(SDC_FILE_CLOCK_PERIOD)]]
opt_clean -purge
write_json $::env(RESULTS_DIR)/area.json
