// Checker binding for mq_weight_table
bind mq_weight_table mq_weight_table_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) weight_table_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_two_patches(cfg_two_patches),
    .cfg_merge_xx(cfg_merge_xx),
    .wrd_valid   (wrd_valid),
    .wrd_type    (wrd_type),
    .wrd_row     (wrd_row),
    .wrd_class   (wrd_class),
    .wrd_class_up(wrd_class_up),
    .wrd_rvalid  (wrd_rvalid),
    .wrd_weights (wrd_weights),
    .wt_req_valid(wt_req_valid),
    .wt_req_ready(wt_req_ready),
    .wt_req_write(wt_req_write),
    .wt_req_addr (wt_req_addr),
    .wt_req_data (wt_req_data),
    .wt_rsp_valid(wt_rsp_valid),
    .wt_rsp_data (wt_rsp_data),
    .wt_init_busy(wt_init_busy),
    .access_read (access_issue),
    .access_bank (access_bank_reg),
    .access_word (access_word_reg)
);
