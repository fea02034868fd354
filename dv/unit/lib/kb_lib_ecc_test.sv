module kb_lib_ecc_test
  import kb_pkg::*;
#(
    parameter string Name = "ecc",
    parameter int unsigned Cycles = 6000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  logic [ EccDataW-1:0] enc_data;
  logic [EccCheckW-1:0] enc_check;
  logic [ EccDataW-1:0] dec_data;
  logic [EccCheckW-1:0] dec_check;
  logic [ EccDataW-1:0] dec_data_out;
  logic                 dec_ce;
  logic                 dec_ue;

  logic [EccCheckW-1:0] columns      [EccCodeW];

  kb_ecc_enc u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  kb_ecc_dec u_dec (
      .data_i (dec_data),
      .check_i(dec_check),
      .data_o (dec_data_out),
      .ce_o   (dec_ce),
      .ue_o   (dec_ue)
  );

  // columns as the code is defined: the 56 row triples in lexicographic order, eight columns of
  // weight 5, then the check bits
  function automatic void build_columns();
    int unsigned d = 0;
    logic [EccCheckW-1:0] heavy[8] = '{8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f};
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      for (int unsigned j = i + 1; j < EccCheckW; j++) begin
        for (int unsigned k = j + 1; k < EccCheckW; k++) begin
          columns[d] = EccCheckW'((1 << i) | (1 << j) | (1 << k));
          d++;
        end
      end
    end
    for (int unsigned i = 0; i < 8; i++) begin
      columns[56+i] = heavy[i];
    end
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      columns[EccDataW+i] = EccCheckW'(1 << i);
    end
  endfunction

  function automatic logic [EccCheckW-1:0] reference_check(logic [EccDataW-1:0] data);
    logic [EccCheckW-1:0] check = '0;
    for (int unsigned d = 0; d < EccDataW; d++) begin
      if (data[d]) check ^= columns[d];
    end
    return check;
  endfunction

  function automatic logic [EccDataW-1:0] random_data(int unsigned index);
    case (index % 16)
      0: return '0;
      1: return '1;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // the package rows against the columns above, and 26 ones a row
  function automatic int check_rows();
    int mismatches = 0;
    for (int unsigned i = 0; i < EccCheckW; i++) begin
      if ($countones(EccCheckRows[i]) != 26) mismatches++;
      for (int unsigned d = 0; d < EccDataW; d++) begin
        if (EccCheckRows[i][d] != columns[d][i]) mismatches++;
      end
    end
    return mismatches;
  endfunction

  initial begin
    logic        [ EccCodeW-1:0] codeword;
    logic        [ EccDataW-1:0] data;
    logic        [ EccDataW-1:0] expected_data;
    logic        [EccCheckW-1:0] syndrome;
    bit                          expected_ce;
    bit                          expected_ue;
    int unsigned                 position;
    int unsigned                 other;

    done_o = 1'b0;
    errors_o = 0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    build_columns();
    errors_o += check_rows();

    wait (start_i);
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk_i);
      data = random_data(i / 4);
      enc_data = data;
      codeword = {reference_check(data), data};
      expected_data = data;
      expected_ce = 1'b0;
      expected_ue = 1'b0;

      case (i % 4)
        // every syndrome value on the stored check bits
        0: begin
          syndrome = EccCheckW'(i / 4);
          codeword[EccCodeW-1:EccDataW] ^= syndrome;
          if (syndrome != '0) begin
            expected_ue = 1'b1;
            for (int unsigned p = 0; p < EccCodeW; p++) begin
              // the decoder takes it for an error at that position
              if (columns[p] == syndrome) begin
                expected_ce = 1'b1;
                expected_ue = 1'b0;
                if (p < EccDataW) expected_data[p] = !data[p];
              end
            end
          end
        end
        // one stored bit
        1: begin
          position = (i / 4) % EccCodeW;
          codeword ^= EccCodeW'(1) << position;
          expected_ce = 1'b1;
        end
        // two stored bits: flagged, data as read
        2: begin
          position = $urandom_range(EccCodeW - 1);
          other = (position + 1 + $urandom_range(EccCodeW - 2)) % EccCodeW;
          codeword ^= (EccCodeW'(1) << position) ^ (EccCodeW'(1) << other);
          expected_data = codeword[EccDataW-1:0];
          expected_ue   = 1'b1;
        end
        default: begin
        end
      endcase

      // an uncorrectable syndrome leaves the data as read
      if (expected_ue) expected_data = codeword[EccDataW-1:0];
      dec_data  = codeword[EccDataW-1:0];
      dec_check = codeword[EccCodeW-1:EccDataW];

      @(posedge clk_i);
      if (enc_check !== reference_check(data)) begin
        errors_o++;
        if (errors_o < 10) $display("%s: check bits %h for data %h", Name, enc_check, data);
      end
      if (dec_data_out !== expected_data || dec_ce !== expected_ce || dec_ue !== expected_ue) begin
        errors_o++;
        if (errors_o < 10) begin
          $display("%s: case %0d data %h check %h gave %h ce %b ue %b", Name, i % 4, dec_data,
                   dec_check, dec_data_out, dec_ce, dec_ue);
        end
      end
    end
    done_o = 1'b1;
  end

endmodule
