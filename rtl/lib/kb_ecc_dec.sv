module kb_ecc_dec
  import kb_pkg::*;
(
    input  logic [ EccDataW-1:0] data_i,
    input  logic [EccCheckW-1:0] check_i,
    output logic [ EccDataW-1:0] data_o,
    output logic                 ce_o,
    output logic                 ue_o
);

  logic [EccCheckW-1:0] recomputed;
  logic [EccCheckW-1:0] syndrome;
  logic [ EccDataW-1:0] data_match;
  logic [EccCheckW-1:0] check_match;

  kb_ecc_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome = recomputed ^ check_i;

  // Every position compares the whole syndrome with its own column, so the match is one
  // 8-input AND after the parity trees and no priority logic follows it.
  always_comb begin
    for (int unsigned d = 0; d < EccDataW; d++) begin
      logic [EccCheckW-1:0] column;
      for (int unsigned i = 0; i < EccCheckW; i++) begin
        column[i] = EccCheckRows[i][d];
      end
      data_match[d] = (syndrome == column);
    end
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      check_match[i] = (syndrome == EccCheckW'(1 << i));
    end
  end

  assign data_o = data_i ^ data_match;
  assign ce_o   = |{data_match, check_match};
  assign ue_o   = (syndrome != '0) && !ce_o;

endmodule
