bind kb_act_spad kb_ecc_chk #(
    .Encoders(ActCodewords),
    .Decoders(4 * ActCodewords)
) u_kb_ecc_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enc_valid_i(act_write),
    .enc_data_i(dma_spad_wr_i.data[ActWordW-1:0]),
    .enc_check_i(encoded_check),
    .dec_valid_i({
      {ActCodewords{rd_valid_q && rd_lane_en_q[3]}},
      {ActCodewords{rd_valid_q && rd_lane_en_q[2]}},
      {ActCodewords{rd_valid_q && rd_lane_en_q[1]}},
      {ActCodewords{rd_valid_q && rd_lane_en_q[0]}}
    }),
    .dec_data_i(lane_raw_data),
    .dec_check_i(lane_raw_check),
    .dec_data_o(lane_data),
    .dec_ce_o(lane_ce),
    .dec_ue_o(lane_ue)
);

bind kb_wgt_spad kb_ecc_chk #(
    .Encoders(WgtCodewords),
    .Decoders(WgtCodewords)
) u_kb_ecc_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enc_valid_i(wgt_write),
    .enc_data_i (dma_spad_wr_i.data),
    .enc_check_i(encoded_check),
    .dec_valid_i({WgtCodewords{rd_valid_q}}),
    .dec_data_i (raw_data),
    .dec_check_i(raw_check),
    .dec_data_o (wspad_seq_rd_data_o),
    .dec_ce_o   (word_ce),
    .dec_ue_o   (word_ue)
);
