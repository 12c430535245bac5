+incdir+rtl
rtl/mq_fifo.v
rtl/mq_peeler_scan.v
rtl/mq_peeler_convert.v
rtl/mq_peeler_front.v
rtl/mq_peeler_claim.v
rtl/mq_peeler_pass.v
rtl/mq_peeler_walk.v
rtl/mq_peeler.v
dv/unit/peeler/waivers.vlt
dv/sva/mq_peeler_checker.sv
dv/sva/mq_peeler_bind.sv
dv/unit/peeler/peeler_tb.sv
dv/unit/peeler/peeler_tb.cpp
dv/model/mq_graph.cpp
