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

  // Soft-error hooks for the C++ testbench, which selects an instance by its scope name. They
  // are exports only, so a build without the testbench links without them.
  export "DPI-C" function kb_fakeram_depth;
  export "DPI-C" function kb_fakeram_width;
  export "DPI-C" function kb_fakeram_read_bit;
  export "DPI-C" function kb_fakeram_flip_bit;

  function automatic int kb_fakeram_depth();
    return int'(Depth);
  endfunction

  function automatic int kb_fakeram_width();
    return int'(Width);
  endfunction

  // 0 or 1, and -1 for a word or bit that does not exist or a bit that is not known
  function automatic int kb_fakeram_read_bit(input int unsigned word, input int unsigned position);
    logic [Width-1:0] value;
    if (word >= Depth || position >= Width) return -1;
    value = mem[AddrW'(word)] >> position;
    if ($isunknown(value[0])) return -1;
    return int'(value[0]);
  endfunction

  // 1 when the bit was inverted, 0 when it does not exist
  function automatic int kb_fakeram_flip_bit(input int unsigned word, input int unsigned position);
    if (word >= Depth || position >= Width) return 0;
    mem[AddrW'(word)] = mem[AddrW'(word)] ^ (Width'(1) << position);
    return 1;
  endfunction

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
