bind kb_accum kb_accum_chk u_kb_accum_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .cmd_all_clear_i         (cmd_all_clear_i),
    .mac_acc_read_valid_i    (mac_acc_read_valid_i),
    .mac_acc_read_i          (mac_acc_read_i),
    .mac_acc_csa_valid_i     (mac_acc_csa_valid_i),
    .mac_acc_csa_i           (mac_acc_csa_i),
    .vpu_acc_rd_valid_i      (vpu_acc_rd_valid_i),
    .vpu_acc_rd_buffer_i     (vpu_acc_rd_buffer_i),
    .vpu_acc_rd_pixel_i      (vpu_acc_rd_pixel_i),
    .acc_cmd_c_ready_o       (acc_cmd_c_ready_o),
    .acc_cmd_c_ready_buffer_o(acc_cmd_c_ready_buffer_o),
    .bank_req                (bank_req),
    .bank_we                 (bank_we),
    .read_map_low            (read_map_low),
    .write_map_low           (write_map_low),
    .map_low_q               (map_low_q)
);
