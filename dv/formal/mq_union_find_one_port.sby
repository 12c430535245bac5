[tasks]
prove
sums
cover

[options]
prove: mode bmc
prove: depth 16
sums: mode bmc
sums: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: abc bmc3
sums: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl rtl/mq_ram_1r1w_mask.v rtl/mq_fifo.v rtl/mq_uf_lane.v rtl/mq_uf_status.v rtl/mq_union_find.v dv/sva/mq_uf_forest_checker.sv dv/formal/mq_union_find_formal.sv --top mq_union_find_formal -G D_MAX=3 -G PORTS_USED=1
prep -flatten -top mq_union_find_formal
prove: chformal -remove c:*a_forest_root_sums
sums: chformal -assert2assume c:*g_write* c:*a_forest_links_apart
memory_map
opt -fast
setundef -zero -init
~cover: opt -full
~cover: techmap
~cover: opt -fast
~cover: setundef -undriven -anyseq
~cover: setundef -anyseq

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_ram_1r1w_mask.v rtl/mq_ram_1r1w_mask.v
rtl/mq_ram_1r1w_body.vh rtl/mq_ram_1r1w_body.vh
rtl/mq_fifo.v rtl/mq_fifo.v
rtl/mq_uf_lane.v rtl/mq_uf_lane.v
rtl/mq_uf_status.v rtl/mq_uf_status.v
rtl/mq_union_find.v rtl/mq_union_find.v
dv/sva/mq_uf_forest_checker.sv dv/sva/mq_uf_forest_checker.sv
dv/sva/mq_uf_forest_bind.sv
dv/formal/mq_union_find_formal.sv dv/formal/mq_union_find_formal.sv
