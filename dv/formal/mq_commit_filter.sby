[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
prove: abc bmc3
cover: smtbmc boolector

[script]
read_slang -I rtl rtl/mq_commit_filter.v dv/sva/mq_commit_boundary_checker.sv dv/formal/mq_commit_filter_formal.sv --top mq_commit_filter_formal -G D_MAX=3 -G WINDOW_LAYERS=4
prep -flatten -top mq_commit_filter_formal
prove: opt -full
prove: techmap
prove: opt -fast
prove: setundef -undriven -anyseq
prove: setundef -anyseq

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_commit_filter.v rtl/mq_commit_filter.v
dv/sva/mq_commit_boundary_checker.sv dv/sva/mq_commit_boundary_checker.sv
dv/formal/mq_commit_filter_formal.sv dv/formal/mq_commit_filter_formal.sv
