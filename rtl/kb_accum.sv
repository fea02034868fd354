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
  localparam int unsigned HalfW = AccW / 2;

  typedef logic [ArrayCols-1:0][AccW-1:0] acc_word_t;

  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [WordAddrW-1:0] addr;
  } acc_slot_t;

  logic                      read_map_low;
  logic                      write_map_low;
  logic      [          1:0] map_low_q;

  logic                      mac_read_d0;
  acc_slot_t                 mac_read_slot_d0;
  logic                      mac_write_d2;
  acc_slot_t                 mac_write_slot_d2;
  logic                      vpu_read_d0;
  acc_slot_t                 vpu_read_slot_d0;

  logic      [    Banks-1:0] bank_req;
  logic      [    Banks-1:0] bank_we;
  logic      [WordAddrW-1:0] bank_addr         [Banks];
  acc_word_t                 bank_rdata        [Banks];

  logic                      read_valid_q1;
  logic                      read_first_q1;
  logic      [    BankW-1:0] read_bank_q1;
  logic      [    BankW-1:0] vpu_read_bank_q1;
  acc_word_t                 old_sum_d1;
  acc_word_t                 old_sum_q2;
  acc_word_t                 csa_sum_q2;
  acc_word_t                 new_sum_d2;

  logic                      c_ready_q;
  logic                      c_ready_buffer_q;

  // Bank and word of a pixel in its buffer. Pixel bit 1 picks the bank, so that the pixels
  // two steps apart in a run differ. Deformable INT4 steps arrive every other cycle, and
  // there bit 0 does the same for neighbouring pixels.
  function automatic acc_slot_t slot_of(logic buffer, logic [PixelW-1:0] pixel, logic map_low);
    acc_slot_t slot;
    if (map_low) begin
      slot.bank = {buffer, pixel[0]};
      slot.addr = pixel[PixelW-1:1];
    end else begin
      slot.bank = {buffer, pixel[1]};
      slot.addr = {pixel[PixelW-1:2], pixel[0]};
    end
    return slot;
  endfunction

  assign read_map_low  = mac_acc_read_i.acc_map_low;
  assign write_map_low = mac_acc_csa_i.acc_map_low;

  // map of each buffer, taken at its first pass so the post-processor reads the same banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_low_q <= '0;
    end else if (mac_write_d2 && mac_acc_csa_i.first_pass) begin
      map_low_q[mac_acc_csa_i.c_buffer] <= write_map_low;
    end
  end

  // requests of the three ports
  assign mac_read_d0 = mac_acc_read_valid_i && !mac_acc_read_i.first_pass;
  assign mac_read_slot_d0 = slot_of(mac_acc_read_i.c_buffer, mac_acc_read_i.pixel, read_map_low);
  assign mac_write_d2 = mac_acc_csa_valid_i && !cmd_all_clear_i;
  assign mac_write_slot_d2 = slot_of(mac_acc_csa_i.c_buffer, mac_acc_csa_i.pixel, write_map_low);
  assign vpu_read_d0 = vpu_acc_rd_valid_i;
  assign vpu_read_slot_d0 = slot_of(
      vpu_acc_rd_buffer_i, vpu_acc_rd_pixel_i, map_low_q[vpu_acc_rd_buffer_i]
  );

  // The hazard rule keeps the array's read off the bank being written, and the command
  // processor keeps the post-processor on the other buffer, so no bank sees two requests.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_req[b]  = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = mac_read_slot_d0.addr;
      if (mac_write_d2 && (mac_write_slot_d2.bank == BankW'(b))) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = mac_write_slot_d2.addr;
      end else if (mac_read_d0 && (mac_read_slot_d0.bank == BankW'(b))) begin
        bank_req[b] = 1'b1;
      end else if (vpu_read_d0 && (vpu_read_slot_d0.bank == BankW'(b))) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = vpu_read_slot_d0.addr;
      end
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
        .wdata_i(new_sum_d2),
        .rdata_o(bank_rdata[b])
    );
  end

  // stage 1, old sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q1 <= 1'b0;
    end else begin
      read_valid_q1 <= mac_acc_read_valid_i && !cmd_all_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mac_acc_read_valid_i) begin
      read_first_q1 <= mac_acc_read_i.first_pass;
      read_bank_q1  <= mac_read_slot_d0.bank;
    end
  end

  assign old_sum_d1 = read_first_q1 ? '0 : bank_rdata[read_bank_q1];

  always_ff @(posedge clk_i) begin
    if (read_valid_q1) begin
      old_sum_q2 <= old_sum_d1;
    end
  end

  // stage 2, one 3:2 row and one carry-propagate add per channel

  // taken whole, because a member named sum cannot be indexed in place by every tool
  assign csa_sum_q2 = mac_acc_csa_i.sum;

  // The add is split into halves, the upper one formed for both carries, because a ripple
  // chain over 32 bits into four macro pins misses the cycle.
  always_comb begin
    logic [ AccW-1:0] row_sum;
    logic [ AccW-1:0] row_carry;
    logic [  HalfW:0] low_half;
    logic [HalfW-1:0] high_half;
    logic [HalfW-1:0] high_half_carry;
    for (int c = 0; c < ArrayCols; c++) begin
      row_sum = old_sum_q2[c] ^ csa_sum_q2[c] ^ mac_acc_csa_i.carry[c];
      row_carry = ((old_sum_q2[c] & csa_sum_q2[c]) | (old_sum_q2[c] & mac_acc_csa_i.carry[c])
          | (csa_sum_q2[c] & mac_acc_csa_i.carry[c])) << 1;
      low_half = (HalfW + 1)'(row_sum[HalfW-1:0]) + (HalfW + 1)'(row_carry[HalfW-1:0]);
      high_half = row_sum[AccW-1:HalfW] + row_carry[AccW-1:HalfW];
      high_half_carry = row_sum[AccW-1:HalfW] + row_carry[AccW-1:HalfW] + HalfW'(1);
      new_sum_d2[c] = {low_half[HalfW] ? high_half_carry : high_half, low_half[HalfW-1:0]};
    end
  end

  // post-processor read data
  always_ff @(posedge clk_i) begin
    if (vpu_read_d0) begin
      vpu_read_bank_q1 <= vpu_read_slot_d0.bank;
    end
  end

  assign acc_vpu_rd_data_o = bank_rdata[vpu_read_bank_q1];

  // buffer ready after the write of the step tagged c_done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ready_q <= 1'b0;
    end else begin
      c_ready_q <= mac_write_d2 && mac_acc_csa_i.c_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ready_buffer_q <= 1'b0;
    end else if (mac_write_d2 && mac_acc_csa_i.c_done) begin
      c_ready_buffer_q <= mac_acc_csa_i.c_buffer;
    end
  end

  assign acc_cmd_c_ready_o = c_ready_q;
  assign acc_cmd_c_ready_buffer_o = c_ready_buffer_q;

endmodule
