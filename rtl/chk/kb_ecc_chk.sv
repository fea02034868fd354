module kb_ecc_chk
  import kb_pkg::*;
#(
    parameter int unsigned Decoders = 1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [Decoders-1:0]                dec_valid_i,
    input logic [Decoders-1:0][ EccDataW-1:0] dec_data_i,
    input logic [Decoders-1:0][EccCheckW-1:0] dec_check_i,
    input logic [Decoders-1:0][ EccDataW-1:0] dec_data_o,
    input logic [Decoders-1:0]                dec_ce_o,
    input logic [Decoders-1:0]                dec_ue_o
);

  logic [Decoders-1:0][EccCheckW-1:0] syndrome;
  logic [Decoders-1:0]                clean;
  logic [Decoders-1:0]                even;
  logic [Decoders-1:0]                data_named;
  logic [Decoders-1:0]                check_named;
  logic [Decoders-1:0]                named;

  function automatic logic [EccCheckW-1:0] parity_of(logic [EccDataW-1:0] data);
    logic [EccCheckW-1:0] parity;
    for (int unsigned row = 0; row < EccCheckW; row++) begin
      parity[row] = ^(data & EccCheckRows[row]);
    end
    return parity;
  endfunction

  // data bits whose column equals the syndrome
  function automatic logic [EccDataW-1:0] flips_of(logic [EccCheckW-1:0] value);
    logic [EccDataW-1:0] flips;
    for (int unsigned position = 0; position < EccDataW; position++) begin
      logic [EccCheckW-1:0] column;
      for (int unsigned row = 0; row < EccCheckW; row++) begin
        column[row] = EccCheckRows[row][position];
      end
      flips[position] = value == column;
    end
    return flips;
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < Decoders; c++) begin
      syndrome[c] = parity_of(dec_data_i[c]) ^ dec_check_i[c];
      clean[c] = syndrome[c] == '0;
      even[c] = !clean[c] && !(^syndrome[c]);
      check_named[c] = !clean[c] && ((syndrome[c] & (syndrome[c] - 1'b1)) == '0);
      data_named[c] = flips_of(syndrome[c]) != '0;
      named[c] = data_named[c] || check_named[c];
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Each decoder is held to the decode rule on every read, whatever the stored word. A single
  // flip names one column and a double flip gives an even nonzero syndrome.
  for (genvar c = 0; c < Decoders; c++) begin : g_decoder
    a_clean_data :
    assert property (dec_valid_i[c] && clean[c] |-> dec_data_o[c] == dec_data_i[c]);

    a_clean_quiet :
    assert property (dec_valid_i[c] && clean[c] |-> !dec_ce_o[c] && !dec_ue_o[c]);

    a_single_data :
    assert property (dec_valid_i[c] && named[c] |-> dec_data_o[c] == (dec_data_i[c] ^ flips_of(
        syndrome[c]
    )));

    a_single_corrected :
    assert property (dec_valid_i[c] && named[c] |-> dec_ce_o[c] && !dec_ue_o[c]);

    a_double_flagged :
    assert property (dec_valid_i[c] && even[c] |-> dec_ue_o[c] && !dec_ce_o[c]);

    a_double_as_read :
    assert property (dec_valid_i[c] && even[c] |-> dec_data_o[c] == dec_data_i[c]);

    a_dec_rule_flags :
    assert property (dec_valid_i[c]
                     |-> dec_ce_o[c] == named[c] && dec_ue_o[c] == (!clean[c] && !named[c]));

    a_dec_rule_data :
    assert property (dec_valid_i[c] && !data_named[c] |-> dec_data_o[c] == dec_data_i[c]);
  end

  c_data_corrected :
  cover property ((dec_valid_i & data_named) != '0);

  c_check_corrected :
  cover property ((dec_valid_i & check_named) != '0);

  c_double_detected :
  cover property ((dec_valid_i & even) != '0);

endmodule
