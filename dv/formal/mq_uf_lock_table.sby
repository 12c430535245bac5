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
read_slang -I rtl rtl/mq_uf_lock_table.v dv/formal/mq_uf_lock_table_formal.sv --top mq_uf_lock_table_formal -G D_MAX=3
prep -top mq_uf_lock_table_formal

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_uf_lock_table.v rtl/mq_uf_lock_table.v
dv/formal/mq_uf_lock_table_formal.sv dv/formal/mq_uf_lock_table_formal.sv
