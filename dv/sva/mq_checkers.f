dv/sva/mq_axis_checker.sv
dv/sva/mq_apb_checker.sv
dv/sva/mq_ram_checker.sv
dv/sva/mq_fifo_checker.sv
dv/sva/mq_ingress_checker.sv
dv/sva/mq_history_checker.sv
dv/sva/mq_weight_table_checker.sv
dv/sva/mq_growth_checker.sv
dv/sva/mq_growth_lane_checker.sv
dv/sva/mq_union_find_checker.sv
dv/sva/mq_uf_forest_checker.sv
dv/sva/mq_peeler_checker.sv
dv/sva/mq_radius_clean_checker.sv
dv/sva/mq_radius_mem_checker.sv
dv/sva/mq_window_manager_checker.sv
dv/sva/mq_round_commit_checker.sv
dv/sva/mq_commit_boundary_checker.sv
dv/sva/mq_job_queue_checker.sv
dv/sva/mq_frame_checker.sv
dv/sva/mq_csr_checker.sv
dv/sva/mq_merge_ctrl_checker.sv
dv/sva/mq_phase_monitor.sv
dv/sva/mq_growth_monitor.sv
dv/sva/mq_ram_bind.sv
dv/sva/mq_fifo_bind.sv
dv/sva/mq_weight_table_bind.sv
dv/sva/mq_growth_bind.sv
dv/sva/mq_union_find_bind.sv
dv/sva/mq_uf_forest_bind.sv
dv/sva/mq_peeler_bind.sv
dv/sva/mq_radius_clean_bind.sv
dv/sva/mq_radius_mem_bind.sv
dv/sva/mq_window_manager_bind.sv
dv/sva/mq_round_commit_bind.sv
dv/sva/mq_job_queue_bind.sv
dv/sva/mq_frame_bind.sv
dv/sva/mq_csr_bind.sv
dv/sva/mq_merge_ctrl_bind.sv
dv/sva/mq_decoder_bind.sv
dv/sva/mq_phase_monitor_bind.sv
dv/sva/mq_growth_monitor_bind.sv
dv/sva/mq_commit_boundary_bind.sv
