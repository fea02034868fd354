bind kb_fifo kb_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_kb_fifo_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);

bind kb_ram_sp kb_ram_sp_chk #(
    .Depth(Depth),
    .Width(Width)
) u_kb_ram_sp_chk (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .wdata_i(wdata_i),
    .rdata_o(rdata_o)
);

bind kb_ram_1r1w kb_ram_1r1w_chk #(
    .Depth(Depth),
    .Width(Width)
) u_kb_ram_1r1w_chk (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_data_i)
);
