# Layout of the mem build at D_MAX = 7. At D_MAX = 11 detailed routing took
# 16 GB, more than a shared build machine can give it, and the full build at
# D_MAX = 17 needs more still, so make synth alone runs the full size.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export VERILOG_TOP_PARAMS = D_MAX 7

# Tie cells of the radius memory's macros sit in the narrow channels of their
# block, and the default search of the detailed placement cannot reach a free
# row from there
export DETAIL_PLACEMENT_ARGS = -max_displacement {1500 300}
