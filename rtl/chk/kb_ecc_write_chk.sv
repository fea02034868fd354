module kb_ecc_write_chk
  import kb_pkg::*;
#(
    parameter int unsigned Codewords = ActCodewords,
    parameter int unsigned Words = ActBankWords,
    parameter kb_ecc_mem_e Mem = EccMemAct,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          wr_valid_i,
    input logic           [Codewords-1:0][ EccDataW-1:0] wr_data_i,
    input kb_ecc_inject_t                                inject_i,
    input logic                                          inject_take_o,
    input logic                                          init_busy_o,
    input logic           [    AddrW-1:0]                init_addr_o,
    input logic           [Codewords-1:0][ EccDataW-1:0] data_o,
    input logic           [Codewords-1:0][EccCheckW-1:0] check_o,
    input logic           [Codewords-1:0][EccCheckW-1:0] encoded_check
);

  localparam int unsigned InitCountW = $clog2(Words + 1);

  function automatic logic [EccCheckW-1:0] parity_of(logic [EccDataW-1:0] data);
    logic [EccCheckW-1:0] parity;
    for (int unsigned row = 0; row < EccCheckW; row++) begin
      parity[row] = ^(data & EccCheckRows[row]);
    end
    return parity;
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // initialization: word n in cycle n after reset, zero data and check bits
  logic [InitCountW-1:0] init_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cycles_q <= '0;
    end else if (init_cycles_q < InitCountW'(Words)) begin
      init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  a_init_length :
  assert property (init_busy_o == (init_cycles_q < InitCountW'(Words)));

  a_init_address :
  assert property (init_busy_o |-> init_addr_o == init_cycles_q[AddrW-1:0]);

  a_init_zero :
  assert property (init_busy_o |-> data_o == '0 && check_o == '0);

  // injection
  logic inject_due;

  assign inject_due = wr_valid_i && !init_busy_o && inject_i.arm && (inject_i.mem == Mem);

  a_inject_taken :
  assert property (inject_take_o == inject_due);

  // Every codeword is stored as encoded, except the bits that a taken injection names in its
  // own codeword. A position above 71 names no bit.
  for (genvar k = 0; k < Codewords; k++) begin : g_codeword
    logic [EccCodeW-1:0] flips;
    logic [EccCodeW-1:0] named;

    assign flips = {check_o[k], data_o[k]} ^ {parity_of(wr_data_i[k]), wr_data_i[k]};

    always_comb begin
      named = '0;
      if (inject_take_o && inject_i.codeword == EccCodewordW'(k)) begin
        for (int unsigned p = 0; p < EccCodeW; p++) begin
          named[p] = inject_i.bit_a == EccBitW'(p)
              || (inject_i.double_bit && inject_i.bit_b == EccBitW'(p));
        end
      end
    end

    a_enc_rows :
    assert property (wr_valid_i |-> encoded_check[k] == parity_of(wr_data_i[k]));

    a_stored_word :
    assert property (wr_valid_i && !init_busy_o |-> flips == named);
  end

endmodule
