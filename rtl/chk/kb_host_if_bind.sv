bind kb_host_if kb_host_if_chk u_kb_host_if_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pready_o       (apb_pready_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .host_cmd_pulse_o   (host_cmd_pulse_o),
    .int_status_q       (int_status_q),
    .int_enable_q       (int_enable_q),
    .irq_o              (irq_o),
    .gather_host_stall_i(gather_host_stall_i),
    .dma_host_reads_i   (dma_host_reads_i)
);
