module kb_act_spad
  import kb_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               dma_spad_wr_valid_i,
    input  kb_dma_wr_t                         dma_spad_wr_i,
    input  logic                               gather_spad_rd_valid_i,
    input  logic                               gather_spad_rd_buffer_i,
    input  kb_act_lane_t   [3:0]               gather_spad_rd_lane_i,
    output logic           [3:0][ActWordW-1:0] spad_gather_rd_data_o,
    input  logic                               cmd_spad_draining_i,
    input  kb_ecc_inject_t                     host_spad_inject_i,
    output kb_ecc_taken_t                      spad_host_inject_taken_o,
    output kb_ecc_event_t                      spad_all_ecc_event_o,
    output logic                               spad_all_init_busy_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Pairs = ActBanksPerBuf;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned CountW = $clog2(Pairs * ActCodewords + 1);

  logic          [ ActBanks-1:0]                   bank_write;
  logic          [ ActBanks-1:0]                   bank_read;
  logic          [ ActBanks-1:0][    ActAddrW-1:0] bank_read_addr;
  logic          [ ActBanks-1:0][    ActAddrW-1:0] bank_addr;
  logic          [ ActBanks-1:0][    ActWordW-1:0] bank_rdata;
  logic          [ ActBanks-1:0][   ActCheckW-1:0] bank_rcheck;

  logic                                            init_busy;
  logic          [ ActAddrW-1:0]                   init_addr;
  logic                                            act_write;
  logic                                            inject_take;
  logic          [ ActWordW-1:0]                   write_data;
  logic          [ActCheckW-1:0]                   write_check;

  logic          [    Pairs-1:0]                   pair_read;
  logic          [    Pairs-1:0][    ActAddrW-1:0] pair_addr;

  logic                                            rd_buffer_q;
  logic                                            rd_draining_q;
  logic          [    Pairs-1:0]                   rd_pair_read_q;
  logic          [    Pairs-1:0][    ActAddrW-1:0] rd_pair_addr_q;
  logic                                            rd_valid_q;
  logic          [    Lanes-1:0][       Pairs-1:0] rd_lane_select_q;

  logic          [    Pairs-1:0][    ActWordW-1:0] pair_raw_data;
  logic          [    Pairs-1:0][   ActCheckW-1:0] pair_raw_check;
  logic          [    Pairs-1:0][    ActWordW-1:0] pair_data;
  logic          [    Pairs-1:0][ActCodewords-1:0] pair_ce;
  logic          [    Pairs-1:0][ActCodewords-1:0] pair_ue;
  logic          [    Pairs-1:0][ActCodewords-1:0] pair_ce_read;
  logic          [    Pairs-1:0][ActCodewords-1:0] pair_ue_read;
  logic          [    Lanes-1:0][    ActWordW-1:0] lane_data;
  logic          [    Lanes-1:0][    ActWordW-1:0] data_q;

  kb_ecc_event_t                                   ecc_event_d;
  kb_ecc_event_t                                   ecc_event_q;
  logic          [   CountW-1:0]                   ce_count;

  // bank requests: a DMA write and the lanes of a compute read
  assign act_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstAct);

  always_comb begin
    for (int unsigned b = 0; b < ActBanks; b++) begin
      bank_write[b] = act_write && (dma_spad_wr_i.bank == ActBankW'(b));
      bank_read[b] = 1'b0;
      bank_read_addr[b] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
            && ({gather_spad_rd_buffer_i, gather_spad_rd_lane_i[l].bank} == ActBankW'(b))) begin
          bank_read[b] = 1'b1;
          bank_read_addr[b] = bank_read_addr[b] | gather_spad_rd_lane_i[l].addr;
        end
      end
      if (init_busy) begin
        bank_addr[b] = init_addr;
      end else if (bank_write[b]) begin
        bank_addr[b] = dma_spad_wr_i.addr[ActAddrW-1:0];
      end else begin
        bank_addr[b] = bank_read_addr[b];
      end
    end
  end

  // initialization, injection and write codewords
  kb_ecc_write #(
      .Codewords(ActCodewords),
      .Words    (ActBankWords),
      .Mem      (EccMemAct)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (act_write),
      .wr_data_i    (dma_spad_wr_i.data[ActWordW-1:0]),
      .inject_i     (host_spad_inject_i),
      .inject_take_o(inject_take),
      .init_busy_o  (init_busy),
      .init_addr_o  (init_addr),
      .data_o       (write_data),
      .check_o      (write_check)
  );

  assign spad_all_init_busy_o = init_busy;

  always_comb begin
    spad_host_inject_taken_o.valid = inject_take;
    spad_host_inject_taken_o.loc.bank = dma_spad_wr_i.bank;
    spad_host_inject_taken_o.loc.codeword = host_spad_inject_i.codeword;
    spad_host_inject_taken_o.loc.word = dma_spad_wr_i.addr[ActAddrW-1:0];
  end

  for (genvar b = 0; b < ActBanks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(ActBankWords),
        .Width(ActWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy || bank_write[b] || bank_read[b]),
        .we_i   (init_busy || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );

    kb_ram_sp #(
        .Depth(ActBankWords),
        .Width(ActCheckW)
    ) u_check_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy || bank_write[b] || bank_read[b]),
        .we_i   (init_busy || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_check),
        .rdata_o(bank_rcheck[b])
    );
  end

  // Bank p of both buffers forms pair p. The lanes of one read take distinct banks of one
  // buffer, so each pair serves at most one lane and one decoder pair per pair suffices.
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      pair_read[p] = 1'b0;
      pair_addr[p] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (gather_spad_rd_lane_i[l].en && (gather_spad_rd_lane_i[l].bank == PairW'(p))) begin
          pair_read[p] = 1'b1;
          pair_addr[p] = pair_addr[p] | gather_spad_rd_lane_i[l].addr;
        end
      end
    end
  end

  // read registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_pair_read_q <= '0;
    end else begin
      rd_valid_q <= gather_spad_rd_valid_i;
      rd_pair_read_q <= gather_spad_rd_valid_i ? pair_read : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_buffer_q <= 1'b0;
      rd_draining_q <= 1'b0;
      rd_pair_addr_q <= '0;
      rd_lane_select_q <= '0;
    end else if (gather_spad_rd_valid_i) begin
      rd_buffer_q <= gather_spad_rd_buffer_i;
      rd_draining_q <= cmd_spad_draining_i;
      rd_pair_addr_q <= pair_addr;
      for (int unsigned l = 0; l < Lanes; l++) begin
        for (int unsigned p = 0; p < Pairs; p++) begin
          rd_lane_select_q[l][p] <= gather_spad_rd_lane_i[l].en
              && (gather_spad_rd_lane_i[l].bank == PairW'(p));
        end
      end
    end
  end

  // buffer select ahead of the decoders
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      pair_raw_data[p]  = rd_buffer_q ? bank_rdata[Pairs+p] : bank_rdata[p];
      pair_raw_check[p] = rd_buffer_q ? bank_rcheck[Pairs+p] : bank_rcheck[p];
    end
  end

  // read correction, one decoder per codeword of every pair
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    for (genvar k = 0; k < ActCodewords; k++) begin : g_decode
      kb_ecc_dec u_dec (
          .data_i (pair_raw_data[p][k*EccDataW+:EccDataW]),
          .check_i(pair_raw_check[p][k*EccCheckW+:EccCheckW]),
          .data_o (pair_data[p][k*EccDataW+:EccDataW]),
          .ce_o   (pair_ce[p][k]),
          .ue_o   (pair_ue[p][k])
      );
    end
  end

  // Lanes take their pair's corrected word through a one-hot select. A lane without a read
  // has no select bit set and returns zero, so no stale or unwritten word reaches the blend.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_data[l] = '0;
      for (int unsigned p = 0; p < Pairs; p++) begin
        lane_data[l] = lane_data[l] | (pair_data[p] & {ActWordW{rd_lane_select_q[l][p]}});
      end
    end
  end

  // The corrected words are registered before they leave, because the decoders take most of
  // the cycle after the RAM access. The gather buffer takes them two cycles after the read.
  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      data_q <= lane_data;
    end
  end

  assign spad_gather_rd_data_o = data_q;

  // flags of pairs that a lane read
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      pair_ce_read[p] = rd_pair_read_q[p] ? pair_ce[p] : '0;
      pair_ue_read[p] = rd_pair_read_q[p] ? pair_ue[p] : '0;
    end
  end

  // error event: the lowest bank, then the lowest codeword, of each kind
  always_comb begin
    ecc_event_d = '0;
    ce_count = CountW'($countones(pair_ce_read));
    ecc_event_d.ce_count = EccEventCountW'(ce_count);
    for (int p = Pairs - 1; p >= 0; p--) begin
      for (int k = ActCodewords - 1; k >= 0; k--) begin
        if (pair_ce_read[p][k]) begin
          ecc_event_d.ce = 1'b1;
          ecc_event_d.ce_loc.bank = {rd_buffer_q, PairW'(p)};
          ecc_event_d.ce_loc.codeword = EccCodewordW'(k);
          ecc_event_d.ce_loc.word = rd_pair_addr_q[p];
        end
        if (pair_ue_read[p][k]) begin
          ecc_event_d.ue = 1'b1;
          ecc_event_d.ue_loc.bank = {rd_buffer_q, PairW'(p)};
          ecc_event_d.ue_loc.codeword = EccCodewordW'(k);
          ecc_event_d.ue_loc.word = rd_pair_addr_q[p];
        end
      end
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

  assign spad_all_ecc_event_o = ecc_event_q;

  // fields of other destinations
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    dma_spad_wr_i.addr[10:ActAddrW],
    dma_spad_wr_i.wide,
    dma_spad_wr_i.data[WgtWordW-1:ActWordW]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
