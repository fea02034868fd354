module kb_wgt_spad_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      dma_spad_wr_valid_i,
    input kb_dma_wr_t                dma_spad_wr_i,
    input logic                      seq_wspad_rd_valid_i,
    input logic                      seq_wspad_rd_buffer_i,
    input logic       [WgtAddrW-1:0] seq_wspad_rd_addr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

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

endmodule
