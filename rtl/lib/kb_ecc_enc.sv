module kb_ecc_enc
  import kb_pkg::*;
(
    input  logic [ EccDataW-1:0] data_i,
    output logic [EccCheckW-1:0] check_o
);

  always_comb begin
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      check_o[i] = ^(data_i & EccCheckRows[i]);
    end
  end

endmodule
