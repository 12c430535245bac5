+incdir+rtl
dv/unit/geometry/geometry_tb.sv
dv/model/mq_graph.cpp
dv/unit/geometry/geometry_tb.cpp
