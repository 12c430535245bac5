[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 27
cover: mode cover
cover: depth 27

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl rtl/mq_job_queue.v rtl/mq_commit_filter.v rtl/mq_window_manager.v dv/sva/mq_round_commit_checker.sv dv/sva/mq_round_commit_bind.sv dv/formal/mq_window_manager_formal.sv --top mq_window_manager_formal -G D_MAX=3 -G ROUNDS_MAX=8
prep -flatten -top mq_window_manager_formal
prove: opt -full
prove: techmap
prove: opt -fast
prove: setundef -undriven -anyseq
prove: setundef -anyseq

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_ripple.vh rtl/mq_ripple.vh
rtl/mq_job_queue.v rtl/mq_job_queue.v
rtl/mq_commit_filter.v rtl/mq_commit_filter.v
rtl/mq_window_manager.v rtl/mq_window_manager.v
dv/sva/mq_round_commit_checker.sv dv/sva/mq_round_commit_checker.sv
dv/sva/mq_round_commit_bind.sv dv/sva/mq_round_commit_bind.sv
dv/formal/mq_window_manager_formal.sv dv/formal/mq_window_manager_formal.sv
