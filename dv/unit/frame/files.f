+incdir+rtl
rtl/mq_ram_1r1w.v
rtl/mq_frame.v
dv/sva/mq_frame_checker.sv
dv/sva/mq_frame_bind.sv
dv/unit/frame/frame_tb.sv
dv/model/mq_graph.cpp
dv/model/mq_model.cpp
dv/unit/frame/frame_tb.cpp
