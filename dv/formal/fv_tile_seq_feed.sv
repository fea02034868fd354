module fv_tile_seq_feed
  import kb_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                cmd_all_clear_i,
    input logic                cmd_feed_valid_i,
    input logic                cmd_feed_w_buffer_i,
    input logic [         5:0] cmd_feed_blocks_i,
    input logic                cmd_feed_depthwise_i,
    input logic                cmd_feed_unit_i,
    input logic                cmd_feed_group_odd_i,
    input logic [DwPositionW-1:0] cmd_feed_dw_position_i,
    input logic                cmd_feed_pair_i,
    input logic [         2:0] cmd_feed_kernel_h_i,
    input logic [         2:0] cmd_feed_kernel_w_i,
    input logic [         1:0] cmd_feed_codebook_i,
    input kb_codebook_t        cmd_feed_entries_i,
    input logic [WgtWordW-1:0] wspad_seq_rd_data_i,
    input logic                mac_seq_swap_i,
    input logic                gather_seq_pass_pop_i
);

  // a chunk of at most 32 blocks, a pair's two groups sharing it
  localparam int unsigned BlocksMax = ChunkBlocksMax;
  localparam int unsigned SeqW = 2;
  localparam int unsigned Slots = 1 << SeqW;
  localparam int unsigned RowW = 4;
  localparam int unsigned BlockW = WgtAddrW - RowW;
  localparam int unsigned PassW = 7;
  localparam int unsigned ByteW = 8;
  localparam int unsigned CountW = 2;

  typedef struct packed {
    logic                   w_buffer;
    logic [5:0]             blocks;
    logic                   depthwise;
    logic                   unit;
    logic                   group_odd;
    logic [DwPositionW-1:0] dw_position;
    logic                   pair;
    logic [TapW-1:0]        last_tap;
    kb_codebook_e           codebook;
    kb_codebook_t           entries;
  } compute_t;

  typedef struct packed {
    logic                   valid;
    logic [SeqW-1:0]        seq;
    logic [RowW-1:0]        row;
    logic                   half;
    logic [DwPositionW-1:0] element;
    logic                   read;
    logic                   last;
  } row_tag_t;

  logic                          init_q = 1'b1;

  logic                          feed_ready;
  logic                          rd_valid;
  logic                          rd_buffer;
  logic         [WgtAddrW-1:0]   rd_addr;
  logic                          shadow_we;
  logic         [     RowW-1:0]  shadow_row;
  logic         [WgtWordW-1:0]   shadow_data;
  logic                          wgt_ready;
  logic                          w_free;
  logic                          w_free_buffer;

  compute_t                      ref_q           [Slots];
  compute_t                      accept_cmd;
  compute_t                      read_cmd;
  compute_t                      lookup_cmd;
  compute_t                      fetch_cmd;
  logic                          accept;
  logic         [    SeqW-1:0]   accept_seq_q;
  logic         [    SeqW-1:0]   read_seq_q;
  logic         [    SeqW-1:0]   write_seq_q;
  logic         [    SeqW-1:0]   free_seq_q;
  logic         [    SeqW-1:0]   queued;
  logic         [    SeqW-1:0]   alive;

  logic                          row_issue;
  logic         [     RowW-1:0]  read_row_q;
  logic         [    PassW-1:0]  read_pass_q;
  logic         [     TapW-1:0]  read_tap_q;
  logic                          read_second_q;
  logic         [          5:0]  read_unit;
  logic         [    PassW-1:0]  read_passes;
  logic         [          1:0]  read_shift;
  logic         [     RowW-1:0]  read_mask;
  logic                          read_slot;
  logic                          read_expected;
  logic                          read_last_row;
  logic                          read_last_pass;
  logic                          read_final;
  logic                          read_final_read;
  logic         [   BlockW-1:0]  read_bank_block;
  logic         [WgtAddrW-1:0]   read_addr;
  logic                          final_read_q;

  row_tag_t                      fetch_tag_q;
  row_tag_t                      lookup_tag_q;
  logic         [WgtWordW-1:0]   word_q;
  logic         [WgtWordW-1:0]   write_expect;

  kb_tile_seq_feed u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .cmd_feed_valid_i       (cmd_feed_valid_i),
      .cmd_feed_w_buffer_i    (cmd_feed_w_buffer_i),
      .cmd_feed_blocks_i      (cmd_feed_blocks_i),
      .cmd_feed_depthwise_i   (cmd_feed_depthwise_i),
      .cmd_feed_unit_i        (cmd_feed_unit_i),
      .cmd_feed_group_odd_i   (cmd_feed_group_odd_i),
      .cmd_feed_dw_position_i (cmd_feed_dw_position_i),
      .cmd_feed_pair_i        (cmd_feed_pair_i),
      .cmd_feed_kernel_h_i    (cmd_feed_kernel_h_i),
      .cmd_feed_kernel_w_i    (cmd_feed_kernel_w_i),
      .cmd_feed_codebook_i    (kb_codebook_e'(cmd_feed_codebook_i)),
      .cmd_feed_entries_i     (cmd_feed_entries_i),
      .feed_cmd_ready_o       (feed_ready),
      .seq_wspad_rd_valid_o   (rd_valid),
      .seq_wspad_rd_buffer_o  (rd_buffer),
      .seq_wspad_rd_addr_o    (rd_addr),
      .wspad_seq_rd_data_i    (wspad_seq_rd_data_i),
      .seq_mac_shadow_we_o    (shadow_we),
      .seq_mac_shadow_row_o   (shadow_row),
      .seq_mac_shadow_data_o  (shadow_data),
      .mac_seq_swap_i         (mac_seq_swap_i),
      .seq_gather_wgt_ready_o (wgt_ready),
      .gather_seq_pass_pop_i  (gather_seq_pass_pop_i),
      .seq_cmd_w_free_o       (w_free),
      .seq_cmd_w_free_buffer_o(w_free_buffer)
  );

  // Row r of a block is field 32r + c of its words, low bits first, so a 4-bit row takes the
  // half r[0] and a 2-bit row the quarter r[1:0] of its word. A depthwise element k of a word
  // holds channel i in field 16k + i, and its row holds only the channel of the row, on the
  // diagonal of the accumulator half. A unit row holds 1 there.
  function automatic logic [WgtWordW-1:0] expected_row(input compute_t c, input row_tag_t tag,
                                                       input logic [WgtWordW-1:0] word);
    logic [WgtWordW-1:0] result;
    logic [RowW-1:0] row;
    logic [3:0] index;
    logic [7:0] column;
    result = '0;
    row = tag.row;
    column = 8'(ChanPerGroup * tag.half) + 8'(row);
    if (c.unit) begin
      result[ByteW*column+:ByteW] = 8'd1;
    end else if (c.depthwise && c.codebook == CodebookIndex4) begin
      index = word[4*(ChanPerGroup*tag.element[1:0]+row)+:4];
      result[ByteW*column+:ByteW] = c.entries[index];
    end else if (c.depthwise && c.codebook == CodebookIndex2) begin
      index = {2'b00, word[2*(ChanPerGroup*tag.element+row)+:2]};
      result[ByteW*column+:ByteW] = c.entries[index];
    end else if (c.depthwise) begin
      result[ByteW*column+:ByteW] = word[(WgtWordW / 2)*tag.element[0]+ByteW*row+:ByteW];
    end else if (c.codebook == CodebookIndex4) begin
      for (int unsigned lane = 0; lane < ArrayCols; lane++) begin
        index = word[4*(ArrayCols*row[0]+lane)+:4];
        result[ByteW*lane+:ByteW] = c.entries[index];
      end
    end else if (c.codebook == CodebookIndex2) begin
      for (int unsigned lane = 0; lane < ArrayCols; lane++) begin
        index = {2'b00, word[2*(ArrayCols*row[1:0]+lane)+:2]};
        result[ByteW*lane+:ByteW] = c.entries[index];
      end
    end else begin
      result = word;
    end
    return result;
  endfunction

  function automatic logic legal(input compute_t c);
    return (c.codebook != 2'd3) && (c.blocks != '0)
        && (c.blocks <= 6'(c.pair ? BlocksMax / 2 : BlocksMax))
        && (!c.unit || (c.blocks == 6'd1 && !c.pair && !c.depthwise))
        && (!c.depthwise || !c.pair);
  endfunction

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign accept_cmd = '{
          w_buffer: cmd_feed_w_buffer_i,
          blocks: cmd_feed_blocks_i,
          depthwise: cmd_feed_depthwise_i,
          unit: cmd_feed_unit_i,
          group_odd: cmd_feed_group_odd_i,
          dw_position: cmd_feed_dw_position_i,
          pair: cmd_feed_pair_i,
          last_tap: TapW'(cmd_feed_kernel_h_i * cmd_feed_kernel_w_i) - 1'b1,
          codebook: kb_codebook_e'(cmd_feed_codebook_i),
          entries: cmd_feed_entries_i
      };

  // The sequencer hands a compute over only when the feeder takes it, and never in a clear. A
  // unit compute is one block of a sampling mode, a depthwise compute is no pair, and the
  // gather unit claims a block only when it is ready.
  always_comb begin
    assume (rst_ni == !init_q);
    assume (!cmd_feed_valid_i || (feed_ready && !cmd_all_clear_i && legal(accept_cmd)));
    assume (!gather_seq_pass_pop_i || wgt_ready);
    if (init_q) begin
      assume (word_q == u_dut.lookup_word_q);
    end
  end

  // reference of the computes taken, read and written
  assign accept = cmd_feed_valid_i && feed_ready;
  assign queued = accept_seq_q - read_seq_q;
  assign alive = accept_seq_q - write_seq_q;
  assign read_cmd = ref_q[read_seq_q];
  assign fetch_cmd = ref_q[fetch_tag_q.seq];
  assign lookup_cmd = ref_q[lookup_tag_q.seq];

  always_comb begin
    case (read_cmd.codebook)
      CodebookIndex4: read_shift = 2'd1;
      CodebookIndex2: read_shift = 2'd2;
      default: read_shift = 2'd0;
    endcase
  end

  // A pair's passes k of the first group and n + k of the second alternate.
  assign row_issue = u_dut.rd_issue;
  assign read_mask = RowW'((1 << read_shift) - 1);
  assign read_slot = (read_row_q & read_mask) == '0;
  assign read_expected = row_issue && !read_cmd.unit && read_slot;
  assign read_passes = read_cmd.pair ? {read_cmd.blocks, 1'b0} : PassW'(read_cmd.blocks);
  assign read_last_row = (read_row_q == '1);
  assign read_last_pass = (read_pass_q + 1'b1 == read_passes);
  assign read_final = row_issue && read_last_row && read_last_pass;
  assign read_final_read = read_expected && read_last_pass && ((read_row_q | read_mask) == '1);
  assign read_bank_block = !read_cmd.pair ? BlockW'(read_pass_q)
      : read_pass_q[0] ? BlockW'(read_cmd.blocks) + BlockW'(read_pass_q >> 1) : BlockW'(read_pass_q >> 1);

  // Depthwise element u = k + p of the compute's pass k and first position p lies in word
  // u / 2, u / 4 or u / 8, and the group's half turns over with the tap count.
  assign read_unit = 6'(read_pass_q) + 6'(read_cmd.dw_position);
  assign read_addr = read_cmd.depthwise ? WgtAddrW'(read_unit >> (read_shift + 1'b1))
      : (WgtAddrW'(read_bank_block) << (RowW - read_shift)) | WgtAddrW'(read_row_q >> read_shift);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ref_q[accept_seq_q] <= accept_cmd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      read_seq_q <= '0;
      write_seq_q <= '0;
      free_seq_q <= '0;
      read_row_q <= '0;
      read_pass_q <= '0;
      read_tap_q <= '0;
      read_second_q <= 1'b0;
      fetch_tag_q <= '0;
      lookup_tag_q <= '0;
      final_read_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      accept_seq_q <= '0;
      read_seq_q <= '0;
      write_seq_q <= '0;
      free_seq_q <= '0;
      read_row_q <= '0;
      read_pass_q <= '0;
      read_tap_q <= '0;
      read_second_q <= 1'b0;
      fetch_tag_q <= '0;
      lookup_tag_q <= '0;
      final_read_q <= 1'b0;
    end else begin
      if (accept) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
      if (row_issue) begin
        read_row_q <= read_row_q + 1'b1;
      end
      if (row_issue && read_last_row) begin
        read_pass_q <= read_last_pass ? '0 : read_pass_q + 1'b1;
        if (read_last_pass || read_tap_q == read_cmd.last_tap) begin
          read_tap_q <= '0;
          read_second_q <= !read_last_pass && !read_second_q;
        end else begin
          read_tap_q <= read_tap_q + 1'b1;
        end
      end
      if (read_final) begin
        read_seq_q <= read_seq_q + 1'b1;
      end
      fetch_tag_q <= '{
          valid: row_issue,
          seq: read_seq_q,
          row: read_row_q,
          half: read_cmd.group_odd ^ read_second_q,
          element: read_unit[DwPositionW-1:0],
          read: read_expected,
          last: read_final
      };
      lookup_tag_q <= fetch_tag_q;
      if (lookup_tag_q.valid && lookup_tag_q.last) begin
        write_seq_q <= write_seq_q + 1'b1;
      end
      final_read_q <= read_final_read;
      if (read_final_read) begin
        free_seq_q <= read_seq_q;
      end
    end
  end

  // the word of the last read, taken as the bank returns it
  always_ff @(posedge clk_i) begin
    if (fetch_tag_q.valid && fetch_tag_q.read) begin
      word_q <= wspad_seq_rd_data_i;
    end
  end

  assign write_expect = expected_row(lookup_cmd, lookup_tag_q, word_q);

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // bank reads in the slots of the compute's width, at its block's words, none for a unit
      a_read_order :
      assert (!row_issue || (queued != '0 && rd_valid == read_expected && (!read_expected
          || (rd_addr == read_addr && rd_buffer == read_cmd.w_buffer))));
      a_read_is_row : assert (!rd_valid || row_issue);
      a_read_rows_consecutive : assert (read_row_q == '0 || row_issue);

      // every row two cycles after its slot, expanded with its own compute's codebook and width
      a_shadow_write_follows_read : assert (shadow_we == lookup_tag_q.valid);
      a_shadow_row : assert (!shadow_we || shadow_row == lookup_tag_q.row);
      a_shadow_data : assert (!shadow_we || shadow_data == write_expect);

      // one W release per compute that reads, in the cycle after its last read
      a_free_after_last_read : assert (w_free == final_read_q);
      a_free_buffer : assert (!w_free || w_free_buffer == ref_q[free_seq_q].w_buffer);
    end
  end

  // The unit's state agrees with the reference: the queue and the codebook slots hold the
  // computes in flight, the row and block counters the read position, and the two stages the
  // tags of their rows.
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_aux_counts :
      assert (alive <= SeqW'(2) && queued <= alive && read_seq_q - write_seq_q <= SeqW'(1)
          && (!lookup_tag_q.valid || alive != '0)
          && (!fetch_tag_q.valid || alive > fetch_tag_q.seq - write_seq_q)
          && u_dut.queue_count == CountW'(queued)
          && u_dut.entries_count_q == CountW'(alive)
          && u_dut.entries_wr_q == (u_dut.entries_rd_q ^ alive[0]));

      a_aux_legal :
      assert ((alive == '0 || legal(ref_q[write_seq_q]))
          && (alive < SeqW'(2) || legal(ref_q[write_seq_q+1'b1])));

      a_aux_queue :
      assert (u_dut.u_queue.g_flops.wr_ptr_q == (u_dut.u_queue.g_flops.rd_ptr_q ^ queued[0])
          && (queued == '0 || (u_dut.queue_head.w_buffer == read_cmd.w_buffer
          && u_dut.queue_head.blocks == read_cmd.blocks
          && u_dut.queue_head.depthwise == read_cmd.depthwise
          && u_dut.queue_head.unit == read_cmd.unit && u_dut.queue_head.group_odd == read_cmd.group_odd
          && u_dut.queue_head.dw_position == read_cmd.dw_position
          && u_dut.queue_head.last_tap == read_cmd.last_tap
          && u_dut.queue_head.pair == read_cmd.pair && u_dut.queue_head.codebook == read_cmd.codebook))
          && (queued < SeqW'(2)
          || (u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].w_buffer
          == ref_q[read_seq_q+1'b1].w_buffer
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].blocks
          == ref_q[read_seq_q+1'b1].blocks
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].depthwise
          == ref_q[read_seq_q+1'b1].depthwise
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].dw_position
          == ref_q[read_seq_q+1'b1].dw_position
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].last_tap
          == ref_q[read_seq_q+1'b1].last_tap
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].unit
          == ref_q[read_seq_q+1'b1].unit
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].group_odd
          == ref_q[read_seq_q+1'b1].group_odd
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].pair
          == ref_q[read_seq_q+1'b1].pair
          && u_dut.u_queue.g_flops.mem_q[!u_dut.u_queue.g_flops.rd_ptr_q].codebook
          == ref_q[read_seq_q+1'b1].codebook)));

      a_aux_entries :
      assert ((alive == '0 || u_dut.entries_q[u_dut.entries_rd_q] == ref_q[write_seq_q].entries)
          && (alive < SeqW'(2)
          || u_dut.entries_q[!u_dut.entries_rd_q] == ref_q[write_seq_q+1'b1].entries));

      a_aux_read :
      assert (u_dut.rd_row_q == read_row_q && u_dut.rd_busy_q == (read_row_q != '0)
          && (queued != '0 || (read_row_q == '0 && read_pass_q == '0))
          && (queued == '0 || read_pass_q < read_passes)
          && (read_cmd.pair ? (u_dut.rd_block_q == BlockW'(read_pass_q >> 1)
          && u_dut.rd_upper_q == read_pass_q[0])
          : (u_dut.rd_block_q == BlockW'(read_pass_q) && !u_dut.rd_upper_q))
          && u_dut.dw_tap_q == read_tap_q && u_dut.dw_second_q == read_second_q);

      a_aux_fetch :
      assert (u_dut.fetch_valid_q == fetch_tag_q.valid
          && u_dut.fetch_read_q == (fetch_tag_q.valid && fetch_tag_q.read)
          && (!fetch_tag_q.valid || (u_dut.fetch_q.row == fetch_tag_q.row
          && u_dut.fetch_q.last == fetch_tag_q.last && u_dut.fetch_q.unit == fetch_cmd.unit
          && u_dut.fetch_q.diagonal == (fetch_cmd.unit || fetch_cmd.depthwise)
          && u_dut.fetch_q.codebook == (fetch_cmd.unit ? CodebookPlain : fetch_cmd.codebook)
          && u_dut.fetch_q.half == fetch_tag_q.half
          && (!fetch_cmd.depthwise || u_dut.fetch_q.element == fetch_tag_q.element)
          && fetch_tag_q.read == (!fetch_cmd.unit
          && (fetch_cmd.codebook == CodebookIndex4 ? !fetch_tag_q.row[0]
          : fetch_cmd.codebook == CodebookIndex2 ? fetch_tag_q.row[1:0] == '0 : 1'b1))
          && (!fetch_tag_q.last || fetch_tag_q.row == '1))));

      a_aux_lookup :
      assert (u_dut.lookup_valid_q == lookup_tag_q.valid
          && (!lookup_tag_q.valid || (u_dut.lookup_q.row == lookup_tag_q.row
          && u_dut.lookup_q.last == lookup_tag_q.last && u_dut.lookup_q.unit == lookup_cmd.unit
          && u_dut.lookup_q.diagonal == (lookup_cmd.unit || lookup_cmd.depthwise)
          && u_dut.lookup_q.codebook == (lookup_cmd.unit ? CodebookPlain : lookup_cmd.codebook)
          && u_dut.lookup_q.half == lookup_tag_q.half
          && (!lookup_cmd.depthwise || u_dut.lookup_q.element == lookup_tag_q.element)
          && (!lookup_tag_q.last || lookup_tag_q.row == '1))));

      // the two stages hold consecutive rows of the oldest computes
      a_aux_order :
      assert ((!lookup_tag_q.valid || lookup_tag_q.seq == write_seq_q)
          && (!fetch_tag_q.valid
          || fetch_tag_q.seq == write_seq_q + SeqW'(lookup_tag_q.valid && lookup_tag_q.last))
          && (!fetch_tag_q.valid || read_seq_q == fetch_tag_q.seq + SeqW'(fetch_tag_q.last))
          && (fetch_tag_q.valid || !lookup_tag_q.valid || read_seq_q == write_seq_q + SeqW'(lookup_tag_q.last))
          && (fetch_tag_q.valid || lookup_tag_q.valid || read_seq_q == write_seq_q)
          && (!fetch_tag_q.valid || read_row_q == fetch_tag_q.row + 1'b1)
          && (!lookup_tag_q.valid || lookup_tag_q.row == '1 || (fetch_tag_q.valid
          && fetch_tag_q.row == lookup_tag_q.row + 1'b1)));

      a_aux_word : assert (word_q == u_dut.lookup_word_q);
    end
  end

endmodule
