module kb_wgt_spad
  import kb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      dma_spad_wr_valid_i,
    input  kb_dma_wr_t                dma_spad_wr_i,
    input  logic                      seq_wspad_rd_valid_i,
    input  logic                      seq_wspad_rd_buffer_i,
    input  logic       [WgtAddrW-1:0] seq_wspad_rd_addr_i,
    output logic       [WgtWordW-1:0] wspad_seq_rd_data_o
);

  localparam int unsigned WgtBanks = 2;

  logic [WgtBanks-1:0]               bank_write;
  logic [WgtBanks-1:0]               bank_read;
  logic [WgtBanks-1:0][WgtAddrW-1:0] bank_addr;
  logic [WgtBanks-1:0][WgtWordW-1:0] bank_rdata;
  logic                              rd_buffer_q;

  // bank requests
  always_comb begin
    for (int unsigned b = 0; b < WgtBanks; b++) begin
      bank_write[b] = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstWgt)
          && (dma_spad_wr_i.bank[0] == b[0]);
      bank_read[b] = seq_wspad_rd_valid_i && (seq_wspad_rd_buffer_i == b[0]);
      bank_addr[b] = bank_write[b] ? dma_spad_wr_i.addr[WgtAddrW-1:0] : seq_wspad_rd_addr_i;
    end
  end

  for (genvar b = 0; b < WgtBanks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(WgtBankWords),
        .Width(WgtWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_write[b] || bank_read[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(dma_spad_wr_i.data),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_buffer_q <= 1'b0;
    end else if (seq_wspad_rd_valid_i) begin
      rd_buffer_q <= seq_wspad_rd_buffer_i;
    end
  end

  assign wspad_seq_rd_data_o = bank_rdata[rd_buffer_q];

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
