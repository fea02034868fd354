bind kb_cmd_walker kb_cmd_walker_chk u_kb_cmd_walker_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .host_cmd_enable_i         (host_cmd_enable_i),
    .decode_walk_layer_i       (decode_walk_layer_i),
    .sched_walk_run_i          (sched_walk_run_i),
    .sched_walk_idle_i         (sched_walk_idle_i),
    .walk_sched_start_o        (walk_sched_start_o),
    .walk_sched_error_o        (walk_sched_error_o),
    .walk_sched_load_valid_o   (walk_sched_load_valid_o),
    .walk_sched_compute_valid_o(walk_sched_compute_valid_o),
    .walk_sched_compute_o      (walk_sched_compute_o),
    .walk_sched_post_valid_o   (walk_sched_post_valid_o),
    .walk_sched_post_o         (walk_sched_post_o),
    .walk_sched_store_valid_o  (walk_sched_store_valid_o),
    .walk_sched_store_o        (walk_sched_store_o),
    .layer_q                   (layer_q)
);
