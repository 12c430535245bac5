+incdir+rtl
rtl/mq_ram_1r1w.v
rtl/mq_ram_1r1w_mask.v
rtl/mq_ingress_header.v
rtl/mq_ingress_walk.v
rtl/mq_ingress_rows.v
rtl/mq_ingress.v
rtl/mq_ingress_merge.v
rtl/mq_history.v
rtl/mq_merge_ctrl.v
dv/sva/mq_ingress_checker.sv
dv/sva/mq_history_checker.sv
dv/sva/mq_merge_ctrl_checker.sv
dv/sva/mq_merge_ctrl_bind.sv
dv/unit/ingress/ingress_tb.sv
dv/model/mq_graph.cpp
dv/model/mq_model.cpp
dv/sampler/mq_sampler.cpp
dv/sampler/mq_surgery.cpp
dv/unit/ingress/ingress_tb.cpp
