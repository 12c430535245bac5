-f rtl/mq_mem.f
dv/sva/mq_growth_checker.sv
dv/sva/mq_growth_lane_checker.sv
dv/sva/mq_radius_mem_checker.sv
dv/sva/mq_growth_bind.sv
dv/sva/mq_radius_mem_bind.sv
dv/sva/mq_radius_clean_checker.sv
dv/sva/mq_radius_clean_bind.sv
dv/sva/mq_union_find_checker.sv
dv/sva/mq_union_find_bind.sv
dv/unit/growth/growth_tb.sv
dv/model/mq_graph.cpp
dv/unit/growth/growth_tb.cpp
