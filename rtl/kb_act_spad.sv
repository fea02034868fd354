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
  localparam int unsigned LaneBankW = 2;
  localparam int unsigned CountW = $clog2(Lanes * ActCodewords + 1);

  logic          [    ActBanks-1:0]                   bank_write;
  logic          [    ActBanks-1:0]                   bank_read;
  logic          [    ActBanks-1:0][    ActAddrW-1:0] bank_read_addr;
  logic          [    ActBanks-1:0][    ActAddrW-1:0] bank_addr;
  logic          [    ActBanks-1:0][    ActWordW-1:0] bank_rdata;
  logic          [    ActBanks-1:0][   ActCheckW-1:0] bank_rcheck;

  logic                                               init_busy_q;
  logic          [    ActAddrW-1:0]                   init_addr_q;

  logic                                               act_write;
  logic                                               inject_take;
  logic          [ActCodewords-1:0][    EccCodeW-1:0] inject_flip;
  logic          [    ActWordW-1:0]                   write_data;
  logic          [   ActCheckW-1:0]                   write_check;
  logic          [ActCodewords-1:0][   EccCheckW-1:0] encoded_check;

  logic                                               rd_valid_q;
  logic                                               rd_buffer_q;
  logic                                               rd_draining_q;
  logic          [       Lanes-1:0]                   rd_lane_en_q;
  logic          [       Lanes-1:0][   LaneBankW-1:0] rd_lane_bank_q;
  logic          [       Lanes-1:0][    ActAddrW-1:0] rd_lane_addr_q;

  logic          [       Lanes-1:0][    ActWordW-1:0] lane_raw_data;
  logic          [       Lanes-1:0][   ActCheckW-1:0] lane_raw_check;
  logic          [       Lanes-1:0][    ActWordW-1:0] lane_data;
  logic          [       Lanes-1:0][ActCodewords-1:0] lane_ce;
  logic          [       Lanes-1:0][ActCodewords-1:0] lane_ue;
  logic          [       Lanes-1:0][ActCodewords-1:0] lane_ce_read;
  logic          [       Lanes-1:0][ActCodewords-1:0] lane_ue_read;

  kb_ecc_event_t                                      ecc_event_d;
  kb_ecc_event_t                                      ecc_event_q;
  logic          [      CountW-1:0]                   ce_count;

  // initialization: the all-zero codeword into every word of every bank after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == ActAddrW'(ActBankWords - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign spad_all_init_busy_o = init_busy_q;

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
      if (init_busy_q) begin
        bank_addr[b] = init_addr_q;
      end else if (bank_write[b]) begin
        bank_addr[b] = dma_spad_wr_i.addr[ActAddrW-1:0];
      end else begin
        bank_addr[b] = bank_read_addr[b];
      end
    end
  end

  // error injection into the stored bits of one DMA write
  assign inject_take = act_write && !init_busy_q && host_spad_inject_i.arm
      && (host_spad_inject_i.mem == EccMemAct);

  always_comb begin
    for (int unsigned k = 0; k < ActCodewords; k++) begin
      inject_flip[k] = '0;
      if (inject_take && (host_spad_inject_i.codeword == EccCodewordW'(k))) begin
        for (int unsigned p = 0; p < EccCodeW; p++) begin
          inject_flip[k][p] = (host_spad_inject_i.bit_a == EccBitW'(p))
              || (host_spad_inject_i.double_bit && (host_spad_inject_i.bit_b == EccBitW'(p)));
        end
      end
    end
  end

  always_comb begin
    spad_host_inject_taken_o.valid = inject_take;
    spad_host_inject_taken_o.loc.bank = dma_spad_wr_i.bank;
    spad_host_inject_taken_o.loc.codeword = host_spad_inject_i.codeword;
    spad_host_inject_taken_o.loc.word = dma_spad_wr_i.addr[ActAddrW-1:0];
  end

  // write codewords
  for (genvar k = 0; k < ActCodewords; k++) begin : g_encode
    kb_ecc_enc u_enc (
        .data_i (dma_spad_wr_i.data[k*EccDataW+:EccDataW]),
        .check_o(encoded_check[k])
    );
  end

  always_comb begin
    for (int unsigned k = 0; k < ActCodewords; k++) begin
      write_data[k*EccDataW+:EccDataW] = dma_spad_wr_i.data[k*EccDataW+:EccDataW]
          ^ inject_flip[k][EccDataW-1:0];
      write_check[k*EccCheckW+:EccCheckW] = encoded_check[k] ^ inject_flip[k][EccCodeW-1:EccDataW];
    end
    if (init_busy_q) begin
      write_data  = '0;
      write_check = '0;
    end
  end

  for (genvar b = 0; b < ActBanks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(ActBankWords),
        .Width(ActWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy_q || bank_write[b] || bank_read[b]),
        .we_i   (init_busy_q || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );

    kb_ram_sp #(
        .Depth(ActBankWords),
        .Width(ActCheckW)
    ) u_check_ram (
        .clk_i  (clk_i),
        .req_i  (init_busy_q || bank_write[b] || bank_read[b]),
        .we_i   (init_busy_q || bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_check),
        .rdata_o(bank_rcheck[b])
    );
  end

  // lane order on return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= gather_spad_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lane_en_q <= '0;
    end else if (gather_spad_rd_valid_i) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        rd_lane_en_q[l] <= gather_spad_rd_lane_i[l].en;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_buffer_q <= 1'b0;
      rd_draining_q <= 1'b0;
      rd_lane_bank_q <= '0;
      rd_lane_addr_q <= '0;
    end else if (gather_spad_rd_valid_i) begin
      rd_buffer_q   <= gather_spad_rd_buffer_i;
      rd_draining_q <= cmd_spad_draining_i;
      for (int unsigned l = 0; l < Lanes; l++) begin
        rd_lane_bank_q[l] <= gather_spad_rd_lane_i[l].bank;
        rd_lane_addr_q[l] <= gather_spad_rd_lane_i[l].addr;
      end
    end
  end

  // read correction, one decoder per codeword of every lane
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_raw_data[l]  = bank_rdata[{rd_buffer_q, rd_lane_bank_q[l]}];
      lane_raw_check[l] = bank_rcheck[{rd_buffer_q, rd_lane_bank_q[l]}];
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    for (genvar k = 0; k < ActCodewords; k++) begin : g_decode
      kb_ecc_dec u_dec (
          .data_i (lane_raw_data[l][k*EccDataW+:EccDataW]),
          .check_i(lane_raw_check[l][k*EccCheckW+:EccCheckW]),
          .data_o (lane_data[l][k*EccDataW+:EccDataW]),
          .ce_o   (lane_ce[l][k]),
          .ue_o   (lane_ue[l][k])
      );
    end
  end

  // Lanes without a read return zero, so no stale or unwritten word reaches the blend.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      spad_gather_rd_data_o[l] = rd_lane_en_q[l] ? lane_data[l] : '0;
      lane_ce_read[l] = (rd_valid_q && rd_lane_en_q[l]) ? lane_ce[l] : '0;
      lane_ue_read[l] = (rd_valid_q && rd_lane_en_q[l]) ? lane_ue[l] : '0;
    end
  end

  // error event: the lowest bank, then the lowest codeword, of each kind
  always_comb begin
    ecc_event_d = '0;
    ce_count = CountW'($countones(lane_ce_read));
    ecc_event_d.ce_count = EccEventCountW'(ce_count);
    for (int b = ActBanksPerBuf - 1; b >= 0; b--) begin
      for (int k = ActCodewords - 1; k >= 0; k--) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (lane_ce_read[l][k] && (rd_lane_bank_q[l] == LaneBankW'(b))) begin
            ecc_event_d.ce = 1'b1;
            ecc_event_d.ce_loc.bank = {rd_buffer_q, rd_lane_bank_q[l]};
            ecc_event_d.ce_loc.codeword = EccCodewordW'(k);
            ecc_event_d.ce_loc.word = rd_lane_addr_q[l];
          end
          if (lane_ue_read[l][k] && (rd_lane_bank_q[l] == LaneBankW'(b))) begin
            ecc_event_d.ue = 1'b1;
            ecc_event_d.ue_loc.bank = {rd_buffer_q, rd_lane_bank_q[l]};
            ecc_event_d.ue_loc.codeword = EccCodewordW'(k);
            ecc_event_d.ue_loc.word = rd_lane_addr_q[l];
          end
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
