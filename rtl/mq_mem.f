+incdir+rtl
rtl/mq_ram_1r1w.v
rtl/mq_ram_1r1w_mask.v
rtl/mq_ram_sp.v
rtl/mq_fifo.v
rtl/mq_ingress_header.v
rtl/mq_ingress_walk.v
rtl/mq_ingress_rows.v
rtl/mq_ingress.v
rtl/mq_history.v
rtl/mq_weight_table.v
rtl/mq_radius_address.v
rtl/mq_radius_mem.v
rtl/mq_growth_lists.v
rtl/mq_growth_locate.v
rtl/mq_growth_geometry.v
rtl/mq_growth_probe.v
rtl/mq_growth_visit.v
rtl/mq_growth_lane.v
rtl/mq_cluster_tracker.v
rtl/mq_growth_stream.v
rtl/mq_growth_frontier.v
rtl/mq_growth_status.v
rtl/mq_growth_issue.v
rtl/mq_growth_load.v
rtl/mq_growth_radius.v
rtl/mq_growth_sequence.v
rtl/mq_growth.v
rtl/mq_uf_lane.v
rtl/mq_uf_status.v
rtl/mq_union_find.v
rtl/mq_peeler_scan.v
rtl/mq_peeler_convert.v
rtl/mq_peeler_front.v
rtl/mq_peeler_claim.v
rtl/mq_peeler_pass.v
rtl/mq_peeler_walk.v
rtl/mq_peeler.v
rtl/mq_commit_filter.v
rtl/mq_job_queue.v
rtl/mq_window_manager.v
rtl/mq_frame.v
rtl/mq_csr.v
rtl/mq_decoder.v
rtl/mq_decoder_mem.v
