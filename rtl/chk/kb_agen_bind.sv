bind kb_agen kb_agen_chk u_kb_agen_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .seq_agen_step_valid_i     (seq_agen_step_valid_i),
    .seq_agen_step_i           (seq_agen_step_i),
    .seq_agen_step_ready_o     (seq_agen_step_ready_o),
    .agen_gather_sample_valid_o(agen_gather_sample_valid_o),
    .agen_gather_sample_o      (agen_gather_sample_o),
    .agen_gather_sample_ready_i(agen_gather_sample_ready_i),
    .agen_cmd_o_free_o         (agen_cmd_o_free_o),
    .inside_y                  (inside_y),
    .inside_x                  (inside_x),
    .window_y                  (window_y),
    .window_x                  (window_x)
);
