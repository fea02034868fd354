// Simulation only. Reads of unwritten words, reads after a write or an idle cycle, and any
// access with an unknown control or address give X.
module kb_fakeram_model #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  initial begin
    for (int i = 0; i < Depth; i++) begin
      mem[i] = 'x;
    end
    rd_out = 'x;
  end

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if ($isunknown({ce_in, we_in, addr_in})) begin
      for (int i = 0; i < Depth; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      rd_out <= (int'(addr_in) < Depth) ? mem[addr_in] : 'x;
    end
  end

endmodule
