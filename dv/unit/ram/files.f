+incdir+rtl
rtl/mq_ram_1r1w.v
rtl/mq_ram_1r1w_mask.v
rtl/mq_ram_sp.v
dv/sva/mq_ram_checker.sv
dv/sva/mq_ram_bind.sv
dv/unit/ram/ram_tb.sv
dv/unit/ram/ram_tb.cpp
