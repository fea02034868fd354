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
    .fetch_decode_table_data_i (fetch_decode_table_data_i)
);
