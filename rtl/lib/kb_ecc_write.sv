module kb_ecc_write
  import kb_pkg::*;
#(
    parameter int unsigned Codewords = ActCodewords,
    parameter int unsigned Words = ActBankWords,
    parameter kb_ecc_mem_e Mem = EccMemAct,
    localparam int unsigned AddrW = $clog2(Words),
    localparam int unsigned DataW = Codewords * EccDataW,
    localparam int unsigned CheckW = Codewords * EccCheckW
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        wr_valid_i,
    input  logic           [ DataW-1:0] wr_data_i,
    input  kb_ecc_inject_t              inject_i,
    output logic                        inject_take_o,
    output logic                        init_busy_o,
    output logic           [ AddrW-1:0] init_addr_o,
    output logic           [ DataW-1:0] data_o,
    output logic           [CheckW-1:0] check_o
);

  logic                                init_busy_q;
  logic [    AddrW-1:0]                init_addr_q;

  logic                                inject_take;
  logic [Codewords-1:0][ EccCodeW-1:0] inject_flip;
  logic [Codewords-1:0][EccCheckW-1:0] encoded_check;
  logic [    DataW-1:0]                write_data;
  logic [   CheckW-1:0]                write_check;

  // initialization: the all-zero codeword into word n of every bank in cycle n after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == AddrW'(Words - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o   = init_busy_q;
  assign init_addr_o   = init_addr_q;

  // injection into the stored bits of one DMA write
  assign inject_take   = wr_valid_i && !init_busy_q && inject_i.arm && (inject_i.mem == Mem);
  assign inject_take_o = inject_take;

  always_comb begin
    for (int unsigned k = 0; k < Codewords; k++) begin
      inject_flip[k] = '0;
      if (inject_take && (inject_i.codeword == EccCodewordW'(k))) begin
        for (int unsigned p = 0; p < EccCodeW; p++) begin
          inject_flip[k][p] = (inject_i.bit_a == EccBitW'(p))
              || (inject_i.double_bit && (inject_i.bit_b == EccBitW'(p)));
        end
      end
    end
  end

  // encode, then flip
  for (genvar k = 0; k < Codewords; k++) begin : g_encode
    kb_ecc_enc u_enc (
        .data_i (wr_data_i[k*EccDataW+:EccDataW]),
        .check_o(encoded_check[k])
    );
  end

  always_comb begin
    for (int unsigned k = 0; k < Codewords; k++) begin
      write_data[k*EccDataW+:EccDataW] = wr_data_i[k*EccDataW+:EccDataW]
          ^ inject_flip[k][EccDataW-1:0];
      write_check[k*EccCheckW+:EccCheckW] = encoded_check[k] ^ inject_flip[k][EccCodeW-1:EccDataW];
    end
    if (init_busy_q) begin
      write_data  = '0;
      write_check = '0;
    end
  end

  assign data_o  = write_data;
  assign check_o = write_check;

endmodule
