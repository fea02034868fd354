module fv_ecc
  import kb_pkg::*;
(
    input logic                clk_i,
    input logic [EccDataW-1:0] data_i,
    input logic [ EccBitW-1:0] bit_a_i,
    input logic [ EccBitW-1:0] bit_b_i,
    input logic [         1:0] flips_i
);

  logic [EccCheckW-1:0] check;
  logic [ EccCodeW-1:0] flip;
  logic [ EccCodeW-1:0] stored;
  logic [ EccDataW-1:0] data;
  logic                 ce;
  logic                 ue;

  kb_ecc_enc u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  // none, one or two distinct stored bits inverted
  always_comb begin
    assume (flips_i <= 2'd2);
    assume (int'(bit_a_i) < EccCodeW);
    assume (int'(bit_b_i) < EccCodeW);
    assume (bit_a_i != bit_b_i);
    flip = '0;
    if (flips_i >= 2'd1) flip[bit_a_i] = 1'b1;
    if (flips_i == 2'd2) flip[bit_b_i] = 1'b1;
  end

  assign stored = {check, data_i} ^ flip;

  kb_ecc_dec u_dec (
      .data_i (stored[EccDataW-1:0]),
      .check_i(stored[EccCodeW-1:EccDataW]),
      .data_o (data),
      .ce_o   (ce),
      .ue_o   (ue)
  );

  always_ff @(posedge clk_i) begin
    a_clean : assert (flips_i != 2'd0 || (data == data_i && !ce && !ue));
    a_single_corrected : assert (flips_i != 2'd1 || (data == data_i && ce && !ue));
    a_double_flagged : assert (flips_i != 2'd2 || (ue && !ce && data == stored[EccDataW-1:0]));
  end

endmodule
