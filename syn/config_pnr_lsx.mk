# Layout of the lsx build at D_MAX = 7, for the same reason as the mem build's.
include $(dir $(lastword $(MAKEFILE_LIST)))config_lsx.mk

export VERILOG_TOP_PARAMS = D_MAX 7

# Tie cells of the radius memory's macros sit in the narrow channels of their
# block, and the default search of the detailed placement cannot reach a free
# row from there
export DETAIL_PLACEMENT_ARGS = -max_displacement {1500 300}
