module kb_ram_sp_chk #(
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i
);

  // The wrapper has no reset, so checks start with the first known request.
  default clocking cb @(posedge clk_i);
  endclocking

  a_access_known :
  assert property (req_i |-> !$isunknown({we_i, addr_i}));

  a_address_in_range :
  assert property (req_i && !$isunknown(addr_i) |-> int'(addr_i) < Depth);

endmodule
