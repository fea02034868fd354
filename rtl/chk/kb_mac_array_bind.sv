bind kb_mac_array kb_mac_array_chk u_kb_mac_array_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cmd_all_clear_i     (cmd_all_clear_i),
    .interp_mac_valid_i  (interp_mac_valid_i),
    .interp_mac_i        (interp_mac_i),
    .seq_mac_shadow_we_i (seq_mac_shadow_we_i),
    .seq_mac_shadow_row_i(seq_mac_shadow_row_i),
    .mac_seq_swap_o      (mac_seq_swap_o),
    .mac_acc_read_valid_o(mac_acc_read_valid_o),
    .mac_acc_read_o      (mac_acc_read_o),
    .mac_acc_csa_valid_o (mac_acc_csa_valid_o),
    .mac_acc_csa_o       (mac_acc_csa_o),
    .mac_host_fire_o     (mac_host_fire_o)
);
