bind kb_wgt_spad kb_wgt_spad_chk u_kb_wgt_spad_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .dma_spad_wr_valid_i      (dma_spad_wr_valid_i),
    .dma_spad_wr_i            (dma_spad_wr_i),
    .seq_wspad_rd_valid_i     (seq_wspad_rd_valid_i),
    .seq_wspad_rd_buffer_i    (seq_wspad_rd_buffer_i),
    .seq_wspad_rd_addr_i      (seq_wspad_rd_addr_i),
    .wspad_seq_rd_data_o      (wspad_seq_rd_data_o),
    .cmd_wspad_draining_i     (cmd_wspad_draining_i),
    .host_wspad_inject_i      (host_wspad_inject_i),
    .wspad_host_inject_taken_o(wspad_host_inject_taken_o),
    .wspad_all_ecc_event_o    (wspad_all_ecc_event_o),
    .wspad_all_init_busy_o    (wspad_all_init_busy_o),
    .word_ce_read             (word_ce_read),
    .word_ue_read             (word_ue_read),
    .raw_data                 (raw_data),
    .raw_check                (raw_check)
);
