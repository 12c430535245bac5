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
read_slang -I rtl rtl/mq_job_queue.v dv/formal/mq_job_queue_formal.sv --top mq_job_queue_formal -G D_MAX=3 -G LSX=1 -G ROUNDS_MAX=10
prep -top mq_job_queue_formal

[files]
rtl/mq_defs.vh rtl/mq_defs.vh
rtl/mq_ripple.vh rtl/mq_ripple.vh
rtl/mq_job_queue.v rtl/mq_job_queue.v
dv/formal/mq_job_queue_formal.sv dv/formal/mq_job_queue_formal.sv
