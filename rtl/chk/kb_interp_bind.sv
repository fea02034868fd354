bind kb_interp kb_interp_chk u_kb_interp_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cmd_all_clear_i      (cmd_all_clear_i),
    .gather_interp_valid_i(gather_interp_valid_i),
    .gather_interp_i      (gather_interp_i),
    .interp_mac_valid_o   (interp_mac_valid_o),
    .interp_mac_o         (interp_mac_o)
);
