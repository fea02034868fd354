module kb_mac_column
  import kb_pkg::*;
(
    input  logic                       int4_i,
    input  logic [2*ActWordW-1:0]      act_i,
    input  logic [ ArrayRows-1:0][7:0] weight_i,
    output logic [      AccW-1:0]      sum_o,
    output logic [      AccW-1:0]      carry_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned ProductW = 13;
  localparam int unsigned Operands = 2 * ArrayRows;
  localparam int unsigned Levels = $clog2(Operands) - 1;

  logic signed [ProductW-1:0] low_product [ArrayRows];
  logic signed [ProductW-1:0] high_product[ArrayRows];
  logic        [    AccW-1:0] operand     [ Operands];

  // two 8x4 products per row
  always_comb begin
    logic signed [ProductW-1:0] act_low;
    logic signed [ProductW-1:0] act_high;
    logic signed [ProductW-1:0] weight_low;
    logic signed [ProductW-1:0] weight_high;
    for (int r = 0; r < ArrayRows; r++) begin
      act_low = ProductW'(signed'(act_i[ByteW*r+:ByteW]));
      act_high = ProductW'(signed'(act_i[ActWordW+ByteW*r+:ByteW]));
      weight_low = ProductW'(signed'({int4_i && weight_i[r][NibbleW-1], weight_i[r][NibbleW-1:0]}));
      weight_high = ProductW'(signed'(weight_i[r][ByteW-1:NibbleW]));
      low_product[r] = act_low * weight_low;
      high_product[r] = act_high * weight_high;
    end
  end

  // In INT8 mode the high product is the upper nibble's and carries a weight of 16.
  always_comb begin
    for (int r = 0; r < ArrayRows; r++) begin
      operand[2*r]   = AccW'(low_product[r]);
      operand[2*r+1] = int4_i ? AccW'(high_product[r]) : AccW'(high_product[r]) << NibbleW;
    end
  end

  // 4:2 compressor tree, two 3:2 rows per level
  always_comb begin
    logic [AccW-1:0] level[Levels+1][Operands];
    logic [AccW-1:0] first_sum;
    logic [AccW-1:0] first_carry;
    logic [AccW-1:0] a;
    logic [AccW-1:0] b;
    logic [AccW-1:0] c;
    logic [AccW-1:0] d;
    for (int l = 0; l <= Levels; l++) begin
      for (int i = 0; i < Operands; i++) begin
        level[l][i] = '0;
      end
    end
    level[0] = operand;
    for (int l = 0; l < Levels; l++) begin
      for (int k = 0; k < (Operands >> (l + 2)); k++) begin
        a = level[l][4*k];
        b = level[l][4*k+1];
        c = level[l][4*k+2];
        d = level[l][4*k+3];
        first_sum = a ^ b ^ c;
        first_carry = ((a & b) | (a & c) | (b & c)) << 1;
        level[l+1][2*k] = first_sum ^ first_carry ^ d;
        level[l+1][2*k+1] = ((first_sum & first_carry) | (first_sum & d) | (first_carry & d)) << 1;
      end
    end
    sum_o   = level[Levels][0];
    carry_o = level[Levels][1];
  end

endmodule
