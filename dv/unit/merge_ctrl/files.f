+incdir+rtl
rtl/mq_merge_ctrl.v
dv/sva/mq_merge_ctrl_checker.sv
dv/sva/mq_merge_ctrl_bind.sv
dv/unit/merge_ctrl/merge_ctrl_tb.sv
dv/unit/merge_ctrl/merge_ctrl_tb.cpp
