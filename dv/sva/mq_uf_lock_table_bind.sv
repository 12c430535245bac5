// Checker binding for mq_uf_lock_table
bind mq_uf_lock_table mq_uf_lock_table_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) lock_table_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .lock_request(lock_request),
    .lock_first  (lock_first),
    .lock_second (lock_second),
    .lock_pair   (lock_pair),
    .lock_grant  (lock_grant),
    .lock_release(lock_release),
    .held_valid  (held_valid),
    .held_addr   (held_addr)
);
