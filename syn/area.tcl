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
source [file join [file dirname [info script]] map.tcl]
set lib_args [mq_map $::env(DESIGN_NAME) $::env(OBJECTS_DIR)/area_abc.constr]
write_json $::env(RESULTS_DIR)/area.json
