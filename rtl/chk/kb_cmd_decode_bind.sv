bind kb_cmd_decode kb_cmd_decode_chk u_kb_cmd_decode_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .decode_walk_valid_o       (decode_walk_valid_o),
    .decode_walk_layer_o       (decode_walk_layer_o),
    .walk_decode_ready_i       (walk_decode_ready_i),
    .fetch_decode_valid_i      (fetch_decode_valid_i),
    .fetch_decode_desc_i       (fetch_decode_desc_i),
    .decode_fetch_ready_o      (decode_fetch_ready_o),
    .fetch_decode_table_valid_i(fetch_decode_table_valid_i),
    .fetch_decode_table_data_i (fetch_decode_table_data_i),
    .decode_idle               (state_q == StIdle),
    .decode_check              (state_q == StCheck),
    .decode_table              (state_q == StTable),
    .layer_valid_q             (layer_valid_q),
    .decode_codebook_wait      (codebook_wait_q)
);
