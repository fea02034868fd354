module kb_wgt_spad_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              dma_spad_wr_valid_i,
    input kb_dma_wr_t                        dma_spad_wr_i,
    input logic                              seq_wspad_rd_valid_i,
    input logic                              seq_wspad_rd_buffer_i,
    input logic           [    WgtAddrW-1:0] seq_wspad_rd_addr_i,
    input logic           [    WgtWordW-1:0] wspad_seq_rd_data_o,
    input logic                              cmd_wspad_draining_i,
    input kb_ecc_inject_t                    host_wspad_inject_i,
    input kb_ecc_taken_t                     wspad_host_inject_taken_o,
    input kb_ecc_event_t                     wspad_all_ecc_event_o,
    input logic                              wspad_all_init_busy_o,
    input logic           [WgtCodewords-1:0] word_ce_read,
    input logic           [WgtCodewords-1:0] word_ue_read,
    input logic           [    WgtWordW-1:0] raw_data,
    input logic           [   WgtCheckW-1:0] raw_check
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WgtBanks = 2;
  localparam int unsigned InitCountW = $clog2(WgtBankWords + 1);

  logic wgt_write;

  assign wgt_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstWgt);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_write_known :
  assert property (dma_spad_wr_valid_i |-> !$isunknown(
      {dma_spad_wr_i.dst, dma_spad_wr_i.bank, dma_spad_wr_i.addr}
  ));

  a_write_shape :
  assert property (wgt_write
                   |-> dma_spad_wr_i.wide && dma_spad_wr_i.bank[ActBankW-1:1] == '0
                   && dma_spad_wr_i.addr[10:WgtAddrW] == '0);

  a_read_known :
  assert property (seq_wspad_rd_valid_i |-> !$isunknown(
      {seq_wspad_rd_buffer_i, seq_wspad_rd_addr_i}
  ));

  a_write_read_apart :
  assert property (wgt_write && seq_wspad_rd_valid_i
                   |-> dma_spad_wr_i.bank[0] != seq_wspad_rd_buffer_i);

  c_write_during_read :
  cover property (wgt_write && seq_wspad_rd_valid_i);

  // initialization length, for the shadow below
  logic [InitCountW-1:0] init_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cycles_q <= '0;
    end else if (init_cycles_q < InitCountW'(WgtBankWords)) begin
      init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  a_init_length :
  assert property (wspad_all_init_busy_o == (init_cycles_q < InitCountW'(WgtBankWords)));

  a_idle_during_init :
  assert property (wspad_all_init_busy_o |-> !wgt_write && !seq_wspad_rd_valid_i);

  // injection
  a_inject_location :
  assert property (wspad_host_inject_taken_o.valid
                   |-> wspad_host_inject_taken_o.loc.bank == ActBankW'(dma_spad_wr_i.bank[0])
                   && wspad_host_inject_taken_o.loc.word == ActAddrW'(dma_spad_wr_i.addr[WgtAddrW-1:0])
                   && wspad_host_inject_taken_o.loc.codeword == host_wspad_inject_i.codeword);

  // Shadow of every written word. A read returns it, corrected, in every codeword that is not
  // flagged uncorrectable.
  logic [WgtWordW-1:0] shadow[WgtBanks][WgtBankWords];
  logic expect_valid_q;
  logic [WgtWordW-1:0] expect_data_q;

  always_ff @(posedge clk_i) begin
    if (wspad_all_init_busy_o) begin
      for (int unsigned b = 0; b < WgtBanks; b++) begin
        shadow[b][init_cycles_q[WgtAddrW-1:0]] <= '0;
      end
    end else if (wgt_write) begin
      shadow[dma_spad_wr_i.bank[0]][dma_spad_wr_i.addr[WgtAddrW-1:0]] <= dma_spad_wr_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= seq_wspad_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_wspad_rd_valid_i) begin
      expect_data_q <= shadow[seq_wspad_rd_buffer_i][seq_wspad_rd_addr_i];
    end
  end

  function automatic logic [EccCheckW-1:0] code_of(logic [EccDataW-1:0] data);
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      code_of[i] = ^(data & EccCheckRows[i]);
    end
  endfunction

  // Stored bits that differ from the codeword of the written word decide the outcome. Beyond two
  // the code promises nothing, so such reads are not checked.
  for (genvar k = 0; k < WgtCodewords; k++) begin : g_codeword
    logic        [EccDataW-1:0] written;
    logic        [EccDataW-1:0] read_data;
    logic        [EccCodeW-1:0] upset;
    int unsigned                upsets;

    assign written = expect_data_q[k*EccDataW+:EccDataW];
    assign read_data = raw_data[k*EccDataW+:EccDataW];
    assign upset = {raw_check[k*EccCheckW+:EccCheckW], read_data} ^ {code_of(written), written};
    assign upsets = $countones(upset);

    a_read_corrected :
    assert property (expect_valid_q && upsets <= 2 && !word_ue_read[k]
                     |-> wspad_seq_rd_data_o[k*EccDataW+:EccDataW] == written);

    a_clean_read :
    assert property (expect_valid_q && upsets == 0 |-> !word_ce_read[k] && !word_ue_read[k]);

    a_single_corrected :
    assert property (expect_valid_q && upsets == 1 |-> word_ce_read[k] && !word_ue_read[k]);

    a_double_flagged :
    assert property (expect_valid_q && upsets == 2
                     |-> word_ue_read[k] && !word_ce_read[k]
                     && wspad_seq_rd_data_o[k*EccDataW+:EccDataW] == read_data);
  end

  a_flags_issued :
  assert property ((word_ce_read != '0 || word_ue_read != '0) |-> expect_valid_q);

  // error events
  logic ecc_error;

  assign ecc_error = wspad_all_ecc_event_o.ce || wspad_all_ecc_event_o.ue;

  a_event_issued :
  assert property (ecc_error |-> $past(seq_wspad_rd_valid_i, 2));

  a_event_count :
  assert property (wspad_all_ecc_event_o.ce == (wspad_all_ecc_event_o.ce_count != '0)
                   && wspad_all_ecc_event_o.ce_count <= EccEventCountW'(WgtCodewords));

  a_event_drain :
  assert property (wspad_all_ecc_event_o.drain == (ecc_error && $past(cmd_wspad_draining_i, 2)));

  a_event_location :
  assert property (ecc_error |-> (wspad_all_ecc_event_o.ce ? wspad_all_ecc_event_o.ce_loc.word
                   : wspad_all_ecc_event_o.ue_loc.word) == ActAddrW'($past(
      seq_wspad_rd_addr_i, 2
  )));

  c_ce :
  cover property (wspad_all_ecc_event_o.ce);

  c_ue :
  cover property (wspad_all_ecc_event_o.ue);

  c_ce_and_ue :
  cover property (wspad_all_ecc_event_o.ce && wspad_all_ecc_event_o.ue);

  c_error_draining :
  cover property (ecc_error && wspad_all_ecc_event_o.drain);

  c_arm_during_init :
  cover property (wspad_all_init_busy_o && host_wspad_inject_i.arm
                  && host_wspad_inject_i.mem == EccMemWgt);

  c_inject_taken :
  cover property (wspad_host_inject_taken_o.valid);

endmodule
