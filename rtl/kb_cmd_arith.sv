module kb_cmd_arith #(
    parameter  int unsigned OperandW = 16,
    parameter  int unsigned FactorW  = 32,
    parameter  int unsigned ProductW = 40,
    localparam int unsigned CountW   = $clog2(OperandW)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                cmd_all_clear_i,
    input  logic                start_i,
    input  logic                divide_i,
    input  logic [OperandW-1:0] a_i,
    input  logic [ FactorW-1:0] b_i,
    output logic                done_o,
    output logic [ProductW-1:0] product_o,
    output logic [OperandW-1:0] quotient_o,
    output logic [OperandW-1:0] remainder_o
);

  localparam int unsigned AccW = FactorW + OperandW;

  logic                busy_q;
  logic                divide_q;
  logic                done_q;
  logic [  CountW-1:0] count_q;
  logic [OperandW-1:0] a_q;
  logic [ FactorW-1:0] b_q;
  logic [    AccW-1:0] acc_q;
  logic [   FactorW:0] upper_sum;
  logic [  OperandW:0] partial;
  logic [  OperandW:0] reduced;
  logic                fits;
  logic                last;

  // One bit per cycle for both. The multiplier adds into the upper half and shifts right,
  // so its adder is only as wide as the factor.
  assign upper_sum = {1'b0, acc_q[AccW-1:OperandW]} + (a_q[0] ? {1'b0, b_q} : '0);
  assign partial = {acc_q[OperandW-1:0], a_q[OperandW-1]};
  assign fits = partial >= {1'b0, b_q[OperandW-1:0]};
  assign reduced = fits ? partial - {1'b0, b_q[OperandW-1:0]} : partial;
  assign last = (count_q == CountW'(OperandW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      divide_q <= 1'b0;
      count_q  <= '0;
    end else if (cmd_all_clear_i) begin
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      divide_q <= 1'b0;
      count_q  <= '0;
    end else if (start_i) begin
      busy_q   <= 1'b1;
      done_q   <= 1'b0;
      divide_q <= divide_i;
      count_q  <= '0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
      if (last) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end else begin
      done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q   <= a_i;
      b_q   <= b_i;
      acc_q <= '0;
    end else if (busy_q && divide_q) begin
      a_q   <= {a_q[OperandW-2:0], fits};
      acc_q <= AccW'(reduced);
    end else if (busy_q) begin
      a_q   <= a_q >> 1;
      acc_q <= {upper_sum, acc_q[OperandW-1:1]};
    end
  end

  assign done_o      = done_q;
  assign product_o   = acc_q[ProductW-1:0];
  assign quotient_o  = a_q;
  assign remainder_o = acc_q[OperandW-1:0];

endmodule
