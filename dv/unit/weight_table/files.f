+incdir+rtl
rtl/mq_ram_1r1w_mask.v
rtl/mq_weight_table.v
dv/sva/mq_weight_table_checker.sv
dv/sva/mq_weight_table_bind.sv
dv/unit/weight_table/weight_table_tb.sv
dv/unit/weight_table/weight_table_tb.cpp
dv/model/mq_graph.cpp
