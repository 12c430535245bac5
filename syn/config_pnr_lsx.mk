# Layout of the lsx build at D_MAX = 7, for the same reason as the mem build's.
include $(dir $(lastword $(MAKEFILE_LIST)))config_lsx.mk

export VERILOG_TOP_PARAMS = D_MAX 7

# Every detailed placement of the layout searches wider (syn/pnr_place.tcl)
export PRE_DETAIL_PLACE_TCL             = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_CTS_TCL                      = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(MQ_ROOT)/syn/pnr_place.tcl
