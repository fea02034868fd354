module kb_ram_sp_chk #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [Width-1:0] wdata_i,
    input logic [Width-1:0] rdata_o
);

  // The wrapper has no reset, so checks start with the first known request.
  default clocking cb @(posedge clk_i);
  endclocking

  a_access_known :
  assert property (req_i |-> !$isunknown({we_i, addr_i}));

  a_address_in_range :
  assert property (req_i && !$isunknown(addr_i) |-> int'(addr_i) < Depth);

  // a read returns the last word written to its address
  logic [Width-1:0] model_mem      [Depth];
  // The wrapper has no reset, so the record of written words and the read flag start at zero
  // by their declarations.
  // verilator lint_off PROCASSINIT
  logic [Depth-1:0] written_q = '0;
  logic             read_q = 1'b0;
  // verilator lint_on PROCASSINIT
  logic [Width-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    read_q <= 1'b0;
    if (req_i && !$isunknown({we_i, addr_i})) begin
      if (we_i) begin
        model_mem[addr_i] <= wdata_i;
        written_q[addr_i] <= 1'b1;
      end else if (written_q[addr_i]) begin
        read_q <= 1'b1;
        expected_q <= model_mem[addr_i];
      end
    end
  end

  // A soft-error test inverts a stored bit of the RAM model from the testbench and the same bit
  // here, so that the check follows the upset.
  export "DPI-C" function kb_ram_sp_chk_flip_bit;

  function automatic int kb_ram_sp_chk_flip_bit(input int unsigned word,
                                                input int unsigned position);
    if (word >= Depth || position >= Width) return 0;
    model_mem[AddrW'(word)] = model_mem[AddrW'(word)] ^ (Width'(1) << position);
    return 1;
  endfunction

  a_read_last_write :
  assert property (read_q |-> rdata_o === expected_q);

endmodule
