bind kb_act_spad kb_ecc_chk #(
    .Decoders(ActBanksPerBuf * ActCodewords)
) u_kb_ecc_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dec_valid_i({
      {ActCodewords{rd_pair_read_q[3]}},
      {ActCodewords{rd_pair_read_q[2]}},
      {ActCodewords{rd_pair_read_q[1]}},
      {ActCodewords{rd_pair_read_q[0]}}
    }),
    .dec_data_i(pair_raw_data),
    .dec_check_i(pair_raw_check),
    .dec_data_o(pair_data),
    .dec_ce_o(pair_ce),
    .dec_ue_o(pair_ue)
);

bind kb_wgt_spad kb_ecc_chk #(
    .Decoders(WgtCodewords)
) u_kb_ecc_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .dec_valid_i({WgtCodewords{rd_valid_q}}),
    .dec_data_i (raw_data),
    .dec_check_i(raw_check),
    .dec_data_o (wspad_seq_rd_data_o),
    .dec_ce_o   (word_ce),
    .dec_ue_o   (word_ue)
);

bind kb_ecc_write kb_ecc_write_chk #(
    .Codewords(Codewords),
    .Words    (Words),
    .Mem      (Mem)
) u_kb_ecc_write_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_data_i    (wr_data_i),
    .inject_i     (inject_i),
    .inject_take_o(inject_take_o),
    .init_busy_o  (init_busy_o),
    .init_addr_o  (init_addr_o),
    .data_o       (data_o),
    .check_o      (check_o),
    .encoded_check(encoded_check)
);
