rtl/mq_fifo.v
dv/sva/mq_fifo_checker.sv
dv/sva/mq_fifo_bind.sv
dv/sva/mq_axis_checker.sv
dv/unit/fifo/fifo_tb.sv
dv/unit/fifo/fifo_tb.cpp
