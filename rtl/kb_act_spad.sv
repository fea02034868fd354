module kb_act_spad
  import kb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             dma_spad_wr_valid_i,
    input  kb_dma_wr_t                       dma_spad_wr_i,
    input  logic                             gather_spad_rd_valid_i,
    input  logic                             gather_spad_rd_buffer_i,
    input  kb_act_lane_t [3:0]               gather_spad_rd_lane_i,
    output logic         [3:0][ActWordW-1:0] spad_gather_rd_data_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneBankW = 2;

  logic [ActBanks-1:0]                bank_write;
  logic [ActBanks-1:0]                bank_read;
  logic [ActBanks-1:0][ ActAddrW-1:0] bank_read_addr;
  logic [ActBanks-1:0][ ActAddrW-1:0] bank_addr;
  logic [ActBanks-1:0][ ActWordW-1:0] bank_rdata;

  logic                               rd_buffer_q;
  logic [   Lanes-1:0]                rd_lane_en_q;
  logic [   Lanes-1:0][LaneBankW-1:0] rd_lane_bank_q;

  // bank requests: a DMA write and the lanes of a compute read
  always_comb begin
    for (int unsigned b = 0; b < ActBanks; b++) begin
      bank_write[b] = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstAct)
          && (dma_spad_wr_i.bank == ActBankW'(b));
      bank_read[b] = 1'b0;
      bank_read_addr[b] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
            && ({gather_spad_rd_buffer_i, gather_spad_rd_lane_i[l].bank} == ActBankW'(b))) begin
          bank_read[b] = 1'b1;
          bank_read_addr[b] = bank_read_addr[b] | gather_spad_rd_lane_i[l].addr;
        end
      end
      bank_addr[b] = bank_write[b] ? dma_spad_wr_i.addr[ActAddrW-1:0] : bank_read_addr[b];
    end
  end

  for (genvar b = 0; b < ActBanks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(ActBankWords),
        .Width(ActWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_write[b] || bank_read[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(dma_spad_wr_i.data[ActWordW-1:0]),
        .rdata_o(bank_rdata[b])
    );
  end

  // lane order on return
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
      rd_lane_bank_q <= '0;
    end else if (gather_spad_rd_valid_i) begin
      rd_buffer_q <= gather_spad_rd_buffer_i;
      for (int unsigned l = 0; l < Lanes; l++) begin
        rd_lane_bank_q[l] <= gather_spad_rd_lane_i[l].bank;
      end
    end
  end

  // Lanes without a read return zero, so no stale or unwritten word reaches the blend.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      spad_gather_rd_data_o[l] = rd_lane_en_q[l] ? bank_rdata[{rd_buffer_q, rd_lane_bank_q[l]}]
          : '0;
    end
  end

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
