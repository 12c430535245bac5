[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -I rtl rtl/mq_commit_filter.v dv/sva/mq_commit_boundary_checker.sv dv/formal/mq_commit_filter_formal.sv --top mq_commit_filter_formal -G D_MAX=3 -G WINDOW_LAYERS=4
prep -top mq_commit_filter_formal

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_commit_filter.v rtl/mq_commit_filter.v
dv/sva/mq_commit_boundary_checker.sv dv/sva/mq_commit_boundary_checker.sv
dv/formal/mq_commit_filter_formal.sv dv/formal/mq_commit_filter_formal.sv
