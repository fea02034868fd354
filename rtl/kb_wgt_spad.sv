module kb_wgt_spad
  import kb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          dma_spad_wr_valid_i,
    input  kb_dma_wr_t                    dma_spad_wr_i,
    input  logic                          seq_wspad_rd_valid_i,
    input  logic                          seq_wspad_rd_buffer_i,
    input  logic           [WgtAddrW-1:0] seq_wspad_rd_addr_i,
    output logic           [WgtWordW-1:0] wspad_seq_rd_data_o,
    input  logic                          cmd_wspad_draining_i,
    input  kb_ecc_inject_t                host_wspad_inject_i,
    output kb_ecc_taken_t                 wspad_host_inject_taken_o,
    output kb_ecc_event_t                 wspad_all_ecc_event_o,
    output logic                          wspad_all_init_busy_o
);

  localparam int unsigned WgtBanks = 2;
  localparam int unsigned CountW = $clog2(WgtCodewords + 1);

  logic          [    WgtBanks-1:0]                bank_write;
  logic          [    WgtBanks-1:0]                bank_read;
  logic          [    WgtBanks-1:0][ WgtAddrW-1:0] bank_addr;
  logic          [    WgtBanks-1:0][ WgtWordW-1:0] bank_rdata;
  logic          [    WgtBanks-1:0][WgtCheckW-1:0] bank_rcheck;

  logic                                            init_busy;
  logic          [    WgtAddrW-1:0]                init_addr;
  logic                                            wgt_write;
  logic                                            inject_take;
  logic          [    WgtWordW-1:0]                write_data;
  logic          [   WgtCheckW-1:0]                write_check;

  logic                                            rd_valid_q;
  logic                                            rd_buffer_q;
  logic                                            rd_draining_q;
  logic          [    WgtAddrW-1:0]                rd_addr_q;
  logic          [    WgtWordW-1:0]                raw_data;
  logic          [   WgtCheckW-1:0]                raw_check;
  logic          [WgtCodewords-1:0]                word_ce;
  logic          [WgtCodewords-1:0]                word_ue;
  logic          [WgtCodewords-1:0]                word_ce_read;
  logic          [WgtCodewords-1:0]                word_ue_read;

  kb_ecc_event_t                                   ecc_event_d;
  kb_ecc_event_t                                   ecc_event_q;
  logic          [      CountW-1:0]                ce_count;

  // bank requests
  assign wgt_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstWgt);

  always_comb begin
    for (int unsigned b = 0; b < WgtBanks; b++) begin
      bank_write[b] = wgt_write && (dma_spad_wr_i.bank[0] == b[0]);
      bank_read[b]  = seq_wspad_rd_valid_i && (seq_wspad_rd_buffer_i == b[0]);
      if (init_busy) begin
        bank_addr[b] = init_addr;
      end else if (bank_write[b]) begin
        bank_addr[b] = dma_spad_wr_i.addr[WgtAddrW-1:0];
      end else begin
        bank_addr[b] = seq_wspad_rd_addr_i;
      end
    end
  end

  // initialization, injection and write codewords
  kb_ecc_write #(
      .Codewords(WgtCodewords),
      .Words    (WgtBankWords),
      .Mem      (EccMemWgt)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wgt_write),
      .wr_data_i    (dma_spad_wr_i.data),
      .inject_i     (host_wspad_inject_i),
      .inject_take_o(inject_take),
      .init_busy_o  (init_busy),
      .init_addr_o  (init_addr),
      .data_o       (write_data),
      .check_o      (write_check)
  );

  assign wspad_all_init_busy_o = init_busy;

  always_comb begin
    wspad_host_inject_taken_o.valid = inject_take;
    wspad_host_inject_taken_o.loc.bank = ActBankW'(dma_spad_wr_i.bank[0]);
    wspad_host_inject_taken_o.loc.codeword = host_wspad_inject_i.codeword;
    wspad_host_inject_taken_o.loc.word = ActAddrW'(dma_spad_wr_i.addr[WgtAddrW-1:0]);
  end

  for (genvar b = 0; b < WgtBanks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(WgtBankWords),
        .Width(WgtWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy || bank_write[b] || bank_read[b]),
        .we_i   (init_busy || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );

    kb_ram_sp #(
        .Depth(WgtBankWords),
        .Width(WgtCheckW)
    ) u_check_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy || bank_write[b] || bank_read[b]),
        .we_i   (init_busy || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_check),
        .rdata_o(bank_rcheck[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= seq_wspad_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_buffer_q <= 1'b0;
      rd_draining_q <= 1'b0;
      rd_addr_q <= '0;
    end else if (seq_wspad_rd_valid_i) begin
      rd_buffer_q <= seq_wspad_rd_buffer_i;
      rd_draining_q <= cmd_wspad_draining_i;
      rd_addr_q <= seq_wspad_rd_addr_i;
    end
  end

  // read correction ahead of the feeder's register
  assign raw_data  = bank_rdata[rd_buffer_q];
  assign raw_check = bank_rcheck[rd_buffer_q];

  for (genvar k = 0; k < WgtCodewords; k++) begin : g_decode
    kb_ecc_dec u_dec (
        .data_i (raw_data[k*EccDataW+:EccDataW]),
        .check_i(raw_check[k*EccCheckW+:EccCheckW]),
        .data_o (wspad_seq_rd_data_o[k*EccDataW+:EccDataW]),
        .ce_o   (word_ce[k]),
        .ue_o   (word_ue[k])
    );
  end

  assign word_ce_read = rd_valid_q ? word_ce : '0;
  assign word_ue_read = rd_valid_q ? word_ue : '0;

  // error event: the lowest codeword of each kind
  always_comb begin
    ecc_event_d = '0;
    ce_count = CountW'($countones(word_ce_read));
    ecc_event_d.ce_count = EccEventCountW'(ce_count);
    for (int k = WgtCodewords - 1; k >= 0; k--) begin
      if (word_ce_read[k]) begin
        ecc_event_d.ce = 1'b1;
        ecc_event_d.ce_loc.codeword = EccCodewordW'(k);
      end
      if (word_ue_read[k]) begin
        ecc_event_d.ue = 1'b1;
        ecc_event_d.ue_loc.codeword = EccCodewordW'(k);
      end
    end
    if (ecc_event_d.ce) begin
      ecc_event_d.ce_loc.bank = ActBankW'(rd_buffer_q);
      ecc_event_d.ce_loc.word = ActAddrW'(rd_addr_q);
    end
    if (ecc_event_d.ue) begin
      ecc_event_d.ue_loc.bank = ActBankW'(rd_buffer_q);
      ecc_event_d.ue_loc.word = ActAddrW'(rd_addr_q);
    end
    ecc_event_d.drain = (ecc_event_d.ce || ecc_event_d.ue) && rd_draining_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_event_q <= '0;
    end else begin
      ecc_event_q <= ecc_event_d;
    end
  end

  assign wspad_all_ecc_event_o = ecc_event_q;

  // fields of other destinations
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    dma_spad_wr_i.bank[ActBankW-1:1],
    dma_spad_wr_i.addr[10:WgtAddrW],
    dma_spad_wr_i.wide
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
