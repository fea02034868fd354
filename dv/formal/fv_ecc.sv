module fv_ecc
  import kb_pkg::*;
(
    input logic [ EccDataW-1:0] data_i,
    input logic [  EccBitW-1:0] first_i,
    input logic [  EccBitW-1:0] second_i,
    input logic [ EccDataW-1:0] stored_data_i,
    input logic [EccCheckW-1:0] stored_check_i
);

  logic [EccCheckW-1:0] check;
  logic [ EccCodeW-1:0] codeword;
  logic [ EccCodeW-1:0] single_flip;
  logic [ EccCodeW-1:0] double_flip;
  logic [ EccCodeW-1:0] single_read;
  logic [ EccCodeW-1:0] double_read;

  logic [ EccDataW-1:0] clean_data;
  logic                 clean_ce;
  logic                 clean_ue;
  logic [ EccDataW-1:0] single_data;
  logic                 single_ce;
  logic                 single_ue;
  logic [ EccDataW-1:0] double_data;
  logic                 double_ce;
  logic                 double_ue;
  logic [ EccDataW-1:0] stored_data;
  logic                 stored_ce;
  logic                 stored_ue;

  logic [EccCheckW-1:0] reference_check;
  logic [EccCheckW-1:0] reference_syndrome;
  logic [ EccDataW-1:0] reference_hit;
  logic                 reference_check_hit;
  logic [ EccDataW-1:0] reference_data;
  logic                 reference_ce;
  logic                 reference_ue;

  function automatic logic [EccCheckW-1:0] column_of(int unsigned position);
    logic [EccCheckW-1:0] column;
    for (int unsigned row = 0; row < EccCheckW; row++) begin
      column[row] = EccCheckRows[row][position];
    end
    return column;
  endfunction

  kb_ecc_enc u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  // one codeword read clean, with one flip and with two
  assign codeword    = {check, data_i};
  assign single_flip = EccCodeW'(1) << first_i;
  assign double_flip = single_flip | (EccCodeW'(1) << second_i);
  assign single_read = codeword ^ single_flip;
  assign double_read = codeword ^ double_flip;

  kb_ecc_dec u_dec_clean (
      .data_i (codeword[EccDataW-1:0]),
      .check_i(codeword[EccCodeW-1:EccDataW]),
      .data_o (clean_data),
      .ce_o   (clean_ce),
      .ue_o   (clean_ue)
  );

  kb_ecc_dec u_dec_single (
      .data_i (single_read[EccDataW-1:0]),
      .check_i(single_read[EccCodeW-1:EccDataW]),
      .data_o (single_data),
      .ce_o   (single_ce),
      .ue_o   (single_ue)
  );

  kb_ecc_dec u_dec_double (
      .data_i (double_read[EccDataW-1:0]),
      .check_i(double_read[EccCodeW-1:EccDataW]),
      .data_o (double_data),
      .ce_o   (double_ce),
      .ue_o   (double_ue)
  );

  // any stored word, against the decode rule written from the check rows
  kb_ecc_dec u_dec_stored (
      .data_i (stored_data_i),
      .check_i(stored_check_i),
      .data_o (stored_data),
      .ce_o   (stored_ce),
      .ue_o   (stored_ue)
  );

  always_comb begin
    for (int unsigned row = 0; row < EccCheckW; row++) begin
      reference_check[row] = ^(data_i & EccCheckRows[row]);
      reference_syndrome[row] = ^(stored_data_i & EccCheckRows[row]) ^ stored_check_i[row];
    end
    for (int unsigned position = 0; position < EccDataW; position++) begin
      reference_hit[position] = reference_syndrome == column_of(position);
    end
    reference_check_hit = 1'b0;
    for (int unsigned row = 0; row < EccCheckW; row++) begin
      reference_check_hit |= reference_syndrome == EccCheckW'(1 << row);
    end
    reference_data = stored_data_i ^ reference_hit;
    reference_ce   = (reference_hit != '0) || reference_check_hit;
    reference_ue   = (reference_syndrome != '0) && !reference_ce;
  end

  always_comb begin
    assume (first_i < EccBitW'(EccCodeW));
    assume (second_i < EccBitW'(EccCodeW));
    assume (second_i != first_i);

    a_enc_rows : assert (check == reference_check);
    a_clean_data : assert (clean_data == data_i);
    a_clean_quiet : assert (!clean_ce && !clean_ue);
    a_single_data : assert (single_data == data_i);
    a_single_corrected : assert (single_ce && !single_ue);
    a_double_flagged : assert (double_ue && !double_ce);
    a_double_as_read : assert (double_data == double_read[EccDataW-1:0]);
    a_double_not_silent : assert (double_ue || (double_data == data_i));
    a_dec_rule_data : assert (stored_data == reference_data);
    a_dec_rule_flags : assert ((stored_ce == reference_ce) && (stored_ue == reference_ue));
  end

endmodule
