bind kb_wgt_spad kb_wgt_spad_chk u_kb_wgt_spad_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .dma_spad_wr_valid_i  (dma_spad_wr_valid_i),
    .dma_spad_wr_i        (dma_spad_wr_i),
    .seq_wspad_rd_valid_i (seq_wspad_rd_valid_i),
    .seq_wspad_rd_buffer_i(seq_wspad_rd_buffer_i),
    .seq_wspad_rd_addr_i  (seq_wspad_rd_addr_i)
);
