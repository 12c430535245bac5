# Layout of the mem build at D_MAX = 7. At D_MAX = 11 detailed routing took
# 16 GB, more than a shared build machine can give it, and the full build at
# D_MAX = 17 needs more still, so make synth alone runs the full size.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export VERILOG_TOP_PARAMS = D_MAX 7

# Every detailed placement of the layout searches wider (syn/pnr_place.tcl)
export PRE_DETAIL_PLACE_TCL             = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_CTS_TCL                      = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(MQ_ROOT)/syn/pnr_place.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(MQ_ROOT)/syn/pnr_place.tcl
