module kb_ram_1r1w_chk #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rd_en_i,
    input logic [AddrW-1:0] rd_addr_i,
    input logic [Width-1:0] rd_data_o,
    input logic             wr_en_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i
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

  // a read returns the last word written to its address, the old one in a cycle of both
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
    if (rd_en_i && !$isunknown(rd_addr_i) && written_q[rd_addr_i]) begin
      read_q <= 1'b1;
      expected_q <= model_mem[rd_addr_i];
    end
    if (wr_en_i && !$isunknown(wr_addr_i)) begin
      model_mem[wr_addr_i] <= wr_data_i;
      written_q[wr_addr_i] <= 1'b1;
    end
  end

  a_read_last_write :
  assert property (read_q |-> rd_data_o === expected_q);

endmodule
