module kb_ram_1r1w_chk #(
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rd_en_i,
    input logic [AddrW-1:0] rd_addr_i,
    input logic             wr_en_i,
    input logic [AddrW-1:0] wr_addr_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  a_read_known :
  assert property (rd_en_i |-> !$isunknown(rd_addr_i));

  a_write_known :
  assert property (wr_en_i |-> !$isunknown(wr_addr_i));

  a_read_in_range :
  assert property (rd_en_i && !$isunknown(rd_addr_i) |-> int'(rd_addr_i) < Depth);

  a_write_in_range :
  assert property (wr_en_i && !$isunknown(wr_addr_i) |-> int'(wr_addr_i) < Depth);

endmodule
