bind kb_act_spad kb_act_spad_chk u_kb_act_spad_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .dma_spad_wr_valid_i     (dma_spad_wr_valid_i),
    .dma_spad_wr_i           (dma_spad_wr_i),
    .gather_spad_rd_valid_i  (gather_spad_rd_valid_i),
    .gather_spad_rd_buffer_i (gather_spad_rd_buffer_i),
    .gather_spad_rd_lane_i   (gather_spad_rd_lane_i),
    .spad_gather_rd_data_o   (spad_gather_rd_data_o),
    .cmd_spad_draining_i     (cmd_spad_draining_i),
    .host_spad_inject_i      (host_spad_inject_i),
    .spad_host_inject_taken_o(spad_host_inject_taken_o),
    .spad_all_ecc_event_o    (spad_all_ecc_event_o),
    .spad_all_init_busy_o    (spad_all_init_busy_o),
    .pair_ce_read            (pair_ce_read),
    .pair_ue_read            (pair_ue_read),
    .pair_raw_data           (pair_raw_data),
    .pair_raw_check          (pair_raw_check)
);
