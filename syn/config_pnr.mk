# Layout of the mem build at D_MAX = 11. The full build at D_MAX = 17 needs more
# memory in detailed routing than the machine has, so make synth alone runs it.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export VERILOG_TOP_PARAMS = D_MAX 11
