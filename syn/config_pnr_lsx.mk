# Layout of the lsx build at D_MAX = 7, for the same reason as the mem build's.
include $(dir $(lastword $(MAKEFILE_LIST)))config_lsx.mk

export VERILOG_TOP_PARAMS = D_MAX 7
