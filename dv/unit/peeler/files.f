-f rtl/mq_mem.f
dv/unit/peeler/waivers.vlt
dv/sva/mq_peeler_checker.sv
dv/sva/mq_peeler_bind.sv
dv/unit/peeler/peeler_tb.sv
dv/unit/peeler/peeler_tb.cpp
dv/model/mq_graph.cpp
