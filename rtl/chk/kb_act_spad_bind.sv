bind kb_act_spad kb_act_spad_chk u_kb_act_spad_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dma_spad_wr_valid_i    (dma_spad_wr_valid_i),
    .dma_spad_wr_i          (dma_spad_wr_i),
    .gather_spad_rd_valid_i (gather_spad_rd_valid_i),
    .gather_spad_rd_buffer_i(gather_spad_rd_buffer_i),
    .gather_spad_rd_lane_i  (gather_spad_rd_lane_i)
);
