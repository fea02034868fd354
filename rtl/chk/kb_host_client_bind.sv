bind kb_host_client kb_host_client_chk #(
    .EccInt(EccInt)
) u_kb_host_client_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .host_client_select_i(host_client_select_i),
    .host_client_commit_i(host_client_commit_i),
    .client_host_busy_o  (client_host_busy_o),
    .host_cmd_pulse_o    (host_cmd_pulse_o),
    .cmd_host_status_i   (cmd_host_status_i),
    .int_status_q        (int_status_q),
    .int_enable_q        (int_enable_q),
    .tail_q              (tail_q),
    .err_code_q          (err_code_q),
    .irq_o               (irq_o)
);
