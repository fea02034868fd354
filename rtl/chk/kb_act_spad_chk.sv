module kb_act_spad_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk_i,
    input logic               rst_ni,
    input logic               dma_spad_wr_valid_i,
    input kb_dma_wr_t         dma_spad_wr_i,
    input logic               gather_spad_rd_valid_i,
    input logic               gather_spad_rd_buffer_i,
    input kb_act_lane_t [3:0] gather_spad_rd_lane_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Lanes = 4;

  logic act_write;

  assign act_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstAct);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_write_known :
  assert property (dma_spad_wr_valid_i |-> !$isunknown(
      {dma_spad_wr_i.dst, dma_spad_wr_i.bank, dma_spad_wr_i.addr}
  ));

  a_write_range :
  assert property (act_write |-> dma_spad_wr_i.addr[10:ActAddrW] == '0);

  a_read_known :
  assert property (gather_spad_rd_valid_i |-> !$isunknown(
      {gather_spad_rd_buffer_i, gather_spad_rd_lane_i}
  ));

  // The scoreboard never lets a load fill the buffer that a compute reads. A popped hit whose
  // corners are all outside the image enables no lane and reads nothing, and an ROI COMPUTE
  // with an empty window names no buffer, so only an enabled lane counts as a read.
  logic read_any;

  always_comb begin
    read_any = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      read_any = read_any || gather_spad_rd_lane_i[l].en;
    end
  end

  a_write_other_buffer :
  assert property (act_write && gather_spad_rd_valid_i && read_any
                   |-> dma_spad_wr_i.bank[ActBankW-1] != gather_spad_rd_buffer_i);

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_write_read_apart :
    assert property (act_write && gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
                     |-> dma_spad_wr_i.bank
                     != {gather_spad_rd_buffer_i, gather_spad_rd_lane_i[l].bank});

    for (genvar m = l + 1; m < Lanes; m++) begin : g_other
      a_lanes_distinct :
      assert property (gather_spad_rd_valid_i && gather_spad_rd_lane_i[l].en
                       && gather_spad_rd_lane_i[m].en
                       |-> gather_spad_rd_lane_i[l].bank != gather_spad_rd_lane_i[m].bank);
    end
  end

  c_write_during_read :
  cover property (act_write && gather_spad_rd_valid_i);

endmodule
