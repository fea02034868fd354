bind kb_tile_seq kb_tile_seq_chk #(
    .PopToCopy(PopToCopy)
) u_kb_tile_seq_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_all_clear_i        (cmd_all_clear_i),
    .cmd_seq_compute_valid_i(cmd_seq_compute_valid_i),
    .cmd_seq_compute_i      (cmd_seq_compute_i),
    .cmd_seq_compute_ready_o(cmd_seq_compute_ready_o),
    .seq_agen_step_valid_o  (seq_agen_step_valid_o),
    .seq_agen_step_o        (seq_agen_step_o),
    .seq_agen_deform_o      (seq_agen_deform_o),
    .seq_agen_step_ready_i  (seq_agen_step_ready_i),
    .seq_wspad_rd_valid_o   (seq_wspad_rd_valid_o),
    .seq_wspad_rd_buffer_o  (seq_wspad_rd_buffer_o),
    .seq_wspad_rd_addr_o    (seq_wspad_rd_addr_o),
    .wspad_seq_rd_data_i    (wspad_seq_rd_data_i),
    .seq_mac_shadow_we_o    (seq_mac_shadow_we_o),
    .seq_mac_shadow_row_o   (seq_mac_shadow_row_o),
    .seq_mac_shadow_data_o  (seq_mac_shadow_data_o),
    .mac_seq_swap_i         (mac_seq_swap_i),
    .seq_gather_wgt_ready_o (seq_gather_wgt_ready_o),
    .gather_seq_pass_pop_i  (gather_seq_pass_pop_i),
    .seq_cmd_w_free_o       (seq_cmd_w_free_o),
    .seq_cmd_w_free_buffer_o(seq_cmd_w_free_buffer_o)
);
