[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -I rtl rtl/mq_fifo.v dv/formal/mq_fifo_formal.sv --top mq_fifo_formal -G DEPTH=4 -G WIDTH=2
prep -top mq_fifo_formal

[files]
rtl/mq_fifo.v rtl/mq_fifo.v
dv/formal/mq_fifo_formal.sv dv/formal/mq_fifo_formal.sv
