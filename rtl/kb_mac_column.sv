module kb_mac_column
  import kb_pkg::*;
#(
    localparam int unsigned LowActW  = 8,
    localparam int unsigned HighActW = 12
) (
    input logic [ArrayRows-1:0][LowActW-1:0] low_i,
    input logic [ArrayRows-1:0][LowActW:0] low_last_i,
    input logic [ArrayRows-1:0][HighActW-1:0] high_i,
    input logic [ArrayRows-1:0][HighActW:0] high_last_i,
    input logic [ArrayRows-1:0][7:0] weight_i,
    output logic [AccW-1:0] sum_o,
    output logic [AccW-1:0] carry_o
);

  localparam int unsigned NibbleW = 4;
  localparam int unsigned RowsPerRow = 2 * NibbleW;
  localparam int unsigned Operands = RowsPerRow * ArrayRows + 1;

  // Each partial-product row is a signed value with its sign bit inverted, which reads it
  // as unsigned plus -2^(width-1). The sum of those offsets is added once as a constant.
  localparam int unsigned RowOffset = ((1 << (NibbleW - 1)) - 1) * ((1 << (LowActW - 1)) + (
      1 << (HighActW - 1))) + (1 << (NibbleW - 1)) * ((1 << LowActW) + (1 << HighActW));
  localparam logic [AccW-1:0] Correction = -AccW'(ArrayRows * RowOffset);

  logic [AccW-1:0] operand[Operands];

  function automatic int unsigned reduced(int unsigned count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int unsigned count_at(int unsigned level);
    int unsigned count;
    count = Operands;
    for (int unsigned l = 0; l < level; l++) begin
      count = reduced(count);
    end
    return count;
  endfunction

  // runs at elaboration only, for Levels
  // verilator coverage_off
  function automatic int unsigned levels_for(int unsigned operands);
    int unsigned count;
    int unsigned levels;
    count  = operands;
    levels = 0;
    while (count > 2) begin
      count = reduced(count);
      levels++;
    end
    return levels;
  endfunction
  // verilator coverage_on

  localparam int unsigned Levels = levels_for(Operands);

  // Partial products, four rows per nibble. The top bit of each nibble multiplies an
  // operand that already carries the bit's sign, so every row is added.
  always_comb begin
    logic [ LowActW-1:0] low_row;
    logic [   LowActW:0] low_last_row;
    logic [HighActW-1:0] high_row;
    logic [  HighActW:0] high_last_row;
    for (int r = 0; r < ArrayRows; r++) begin
      for (int j = 0; j < NibbleW - 1; j++) begin
        low_row = low_i[r] & {LowActW{weight_i[r][j]}};
        operand[RowsPerRow*r+j] = AccW'({!low_row[LowActW-1], low_row[LowActW-2:0]}) << j;
        high_row = high_i[r] & {HighActW{weight_i[r][NibbleW+j]}};
        operand[RowsPerRow*r+NibbleW+j] = AccW'({!high_row[HighActW-1], high_row[HighActW-2:0]})
            << j;
      end
      low_last_row = low_last_i[r] & {(LowActW + 1) {weight_i[r][NibbleW-1]}};
      operand[RowsPerRow*r+NibbleW-1] = AccW'({!low_last_row[LowActW], low_last_row[LowActW-1:0]})
          << (NibbleW - 1);
      high_last_row = high_last_i[r] & {(HighActW + 1) {weight_i[r][2*NibbleW-1]}};
      operand[RowsPerRow*r+2*NibbleW-1] = AccW'(
          {!high_last_row[HighActW], high_last_row[HighActW-1:0]}) << (NibbleW - 1);
    end
    operand[Operands-1] = Correction;
  end

  // carry-save tree of 3:2 rows
  always_comb begin
    logic [AccW-1:0] level[Levels+1][Operands];
    logic [AccW-1:0] a;
    logic [AccW-1:0] b;
    logic [AccW-1:0] c;
    a = '0;
    b = '0;
    c = '0;
    for (int l = 0; l <= Levels; l++) begin
      for (int i = 0; i < Operands; i++) begin
        level[l][i] = '0;
      end
    end
    level[0] = operand;
    for (int l = 0; l < Levels; l++) begin
      for (int k = 0; k < count_at(l) / 3; k++) begin
        a = level[l][3*k];
        b = level[l][3*k+1];
        c = level[l][3*k+2];
        level[l+1][2*k] = a ^ b ^ c;
        level[l+1][2*k+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int i = 0; i < count_at(l) % 3; i++) begin
        level[l+1][2*(count_at(l)/3)+i] = level[l][3*(count_at(l)/3)+i];
      end
    end
    sum_o   = level[Levels][0];
    carry_o = level[Levels][1];
  end

endmodule
