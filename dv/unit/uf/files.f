-f rtl/mq_mem.f
dv/sva/mq_union_find_checker.sv
dv/sva/mq_union_find_bind.sv
dv/sva/mq_uf_forest_checker.sv
dv/sva/mq_uf_forest_bind.sv
dv/unit/uf/uf_tb.sv
dv/unit/uf/uf_tb.cpp
