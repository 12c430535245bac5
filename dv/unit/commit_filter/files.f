+incdir+rtl
rtl/mq_commit_filter.v
dv/unit/commit_filter/commit_filter_tb.sv
dv/model/mq_graph.cpp
dv/unit/commit_filter/commit_filter_tb.cpp
