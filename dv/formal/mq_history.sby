[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: btor btormc

[script]
read_slang -I rtl rtl/mq_ram_1r1w_mask.v rtl/mq_history.v dv/formal/mq_history_formal.sv --top mq_history_formal -G D_MAX=3
prep -top mq_history_formal

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_ram_1r1w_mask.v rtl/mq_ram_1r1w_mask.v
rtl/mq_ram_1r1w_body.vh rtl/mq_ram_1r1w_body.vh
rtl/mq_history.v rtl/mq_history.v
dv/formal/mq_history_formal.sv dv/formal/mq_history_formal.sv
