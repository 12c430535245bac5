dv/sva/mq_axis_checker.sv
dv/sva/mq_apb_checker.sv
dv/sva/mq_fifo_checker.sv
dv/sva/mq_ram_checker.sv
dv/unit/sva/sva_tb.sv
dv/unit/sva/sva_tb.cpp
