bind kb_cmd_fetch kb_cmd_fetch_chk u_kb_cmd_fetch_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cmd_all_clear_i      (cmd_all_clear_i),
    .host_cmd_ring_reset_i(host_cmd_ring_reset_i),
    .dma_cmd_desc_valid_i (dma_cmd_desc_valid_i),
    .dma_cmd_desc_last_i  (dma_cmd_desc_last_i),
    .pending_q            (pending_q),
    .request_q            (request_q),
    .desc_valid_q         (desc_valid_q),
    .beat_q               (beat_q),
    .cmd_dma_desc_addr_o  (cmd_dma_desc_addr_o),
    .table_phase_q        (table_phase_q),
    .decode_fetch_ready_i (decode_fetch_ready_i),
    .fetch_decode_desc_o  (fetch_decode_desc_o)
);
