bind kb_agen_deform kb_agen_deform_chk u_kb_agen_deform_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .seq_agen_step_valid_i     (seq_agen_step_valid_i),
    .seq_agen_step_ready_o     (seq_agen_step_ready_o),
    .agen_gather_sample_valid_o(agen_gather_sample_valid_o),
    .agen_gather_sample_o      (agen_gather_sample_o),
    .agen_gather_line_o        (agen_gather_line_o),
    .agen_gather_sample_ready_i(agen_gather_sample_ready_i),
    .dma_spad_wr_valid_i       (dma_spad_wr_valid_i),
    .dma_spad_wr_i             (dma_spad_wr_i),
    .vpu_agen_ofs_wr_valid_i   (vpu_agen_ofs_wr_valid_i),
    .accept                    (accept),
    .ofs_write                 (ofs_write)
);
