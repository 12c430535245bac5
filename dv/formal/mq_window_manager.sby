[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl rtl/mq_job_queue.v rtl/mq_commit_filter.v rtl/mq_window_manager.v dv/sva/mq_round_commit_checker.sv dv/sva/mq_round_commit_bind.sv dv/formal/mq_window_manager_formal.sv --top mq_window_manager_formal -G D_MAX=3 -G ROUNDS_MAX=8
prep -top mq_window_manager_formal

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_job_queue.v rtl/mq_job_queue.v
rtl/mq_commit_filter.v rtl/mq_commit_filter.v
rtl/mq_window_manager.v rtl/mq_window_manager.v
dv/sva/mq_round_commit_checker.sv dv/sva/mq_round_commit_checker.sv
dv/sva/mq_round_commit_bind.sv dv/sva/mq_round_commit_bind.sv
dv/formal/mq_window_manager_formal.sv dv/formal/mq_window_manager_formal.sv
