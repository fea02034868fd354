module kb_accum
  import kb_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   cmd_all_clear_i,
    input  logic                                   mac_acc_read_valid_i,
    input  kb_acc_read_t                           mac_acc_read_i,
    input  logic                                   mac_acc_csa_valid_i,
    input  kb_acc_csa_t                            mac_acc_csa_i,
    input  logic                                   vpu_acc_rd_valid_i,
    input  logic                                   vpu_acc_rd_buffer_i,
    input  logic         [   PixelW-1:0]           vpu_acc_rd_pixel_i,
    output logic         [ArrayCols-1:0][AccW-1:0] acc_vpu_rd_data_o,
    output logic                                   acc_cmd_c_ready_o,
    output logic                                   acc_cmd_c_ready_buffer_o
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned WordsPerBank = TilePixels / 2;
  localparam int unsigned WordAddrW = PixelW - 1;
  localparam int unsigned WordW = ArrayCols * AccW;

  typedef logic [ArrayCols-1:0][AccW-1:0] acc_word_t;

  logic                      mac_read;
  logic      [    BankW-1:0] mac_read_bank;
  logic                      mac_write;
  logic      [    BankW-1:0] mac_write_bank;
  logic      [    BankW-1:0] vpu_read_bank;
  logic      [    BankW-1:0] vpu_read_bank_q;

  logic      [    Banks-1:0] bank_req;
  logic      [    Banks-1:0] bank_we;
  logic      [WordAddrW-1:0] bank_addr        [Banks];
  acc_word_t                 bank_rdata       [Banks];

  acc_word_t                 old_sum;
  acc_word_t                 csa_sum;
  acc_word_t                 new_sum;

  logic                      c_ready_q;
  logic                      c_ready_buffer_q;

  // bank of each access, {buffer, pixel[0]}
  assign mac_read = mac_acc_read_valid_i && !mac_acc_read_i.first_pass;
  assign mac_read_bank = {mac_acc_read_i.c_buffer, mac_acc_read_i.pixel[0]};
  assign mac_write = mac_acc_csa_valid_i && !cmd_all_clear_i;
  assign mac_write_bank = {mac_acc_csa_i.c_buffer, mac_acc_csa_i.pixel[0]};
  assign vpu_read_bank = {vpu_acc_rd_buffer_i, vpu_acc_rd_pixel_i[0]};

  // The parity rule keeps the array's read and write on different banks, and the
  // command processor keeps the post-processor on the other buffer, so no bank sees two
  // requests. The write takes priority in the address mux only to keep it short.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_req[b]  = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = mac_acc_read_i.pixel[PixelW-1:1];
      if (mac_write && (mac_write_bank == BankW'(b))) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = mac_acc_csa_i.pixel[PixelW-1:1];
      end else if (mac_read && (mac_read_bank == BankW'(b))) begin
        bank_req[b] = 1'b1;
      end else if (vpu_acc_rd_valid_i && (vpu_read_bank == BankW'(b))) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = vpu_acc_rd_pixel_i[PixelW-1:1];
      end
    end
  end

  // read-modify-write, one 3:2 row and one carry-propagate add per channel
  assign old_sum = mac_acc_csa_i.first_pass ? '0 : bank_rdata[mac_write_bank];

  // taken whole, because a member named sum cannot be indexed in place by every tool
  assign csa_sum = mac_acc_csa_i.sum;

  always_comb begin
    logic [AccW-1:0] row_sum;
    logic [AccW-1:0] row_carry;
    for (int c = 0; c < ArrayCols; c++) begin
      row_sum = old_sum[c] ^ csa_sum[c] ^ mac_acc_csa_i.carry[c];
      row_carry = ((old_sum[c] & csa_sum[c]) | (old_sum[c] & mac_acc_csa_i.carry[c])
          | (csa_sum[c] & mac_acc_csa_i.carry[c])) << 1;
      new_sum[c] = row_sum + row_carry;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    kb_ram_sp #(
        .Depth(WordsPerBank),
        .Width(WordW)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(new_sum),
        .rdata_o(bank_rdata[b])
    );
  end

  // post-processor read data
  always_ff @(posedge clk_i) begin
    if (vpu_acc_rd_valid_i) begin
      vpu_read_bank_q <= vpu_read_bank;
    end
  end

  assign acc_vpu_rd_data_o = bank_rdata[vpu_read_bank_q];

  // buffer ready after the write of the step tagged c_done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ready_q <= 1'b0;
    end else begin
      c_ready_q <= mac_write && mac_acc_csa_i.c_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ready_buffer_q <= 1'b0;
    end else if (mac_write && mac_acc_csa_i.c_done) begin
      c_ready_buffer_q <= mac_acc_csa_i.c_buffer;
    end
  end

  assign acc_cmd_c_ready_o = c_ready_q;
  assign acc_cmd_c_ready_buffer_o = c_ready_buffer_q;

endmodule
