bind kb_interp kb_interp_chk u_kb_interp_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .gather_interp_frac_valid_i(gather_interp_frac_valid_i),
    .gather_interp_frac_i      (gather_interp_frac_i),
    .gather_interp_valid_i     (gather_interp_valid_i),
    .gather_interp_i           (gather_interp_i),
    .interp_mac_valid_o        (interp_mac_valid_o),
    .interp_mac_o              (interp_mac_o),
    .valid_q1                  (valid_q1),
    .blend_weight_q1           (blend_weight_q1),
    .corner_q1                 (corner_q1),
    .sample_d2                 (sample_d2),
    .replay_rd_en_d1           (replay_rd_en_d1),
    .replay_rd_addr_d1         (replay_rd_addr_d1),
    .replay_wr_en_d2           (replay_wr_en_d2),
    .replay_wr_addr_d2         (replay_wr_addr_d2)
);
