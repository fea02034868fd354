module kb_tile_seq_feed
  import kb_pkg::*;
#(
    parameter int unsigned PopToCopy = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_all_clear_i,
    input  logic                           cmd_feed_valid_i,
    input  logic                           cmd_feed_w_buffer_i,
    input  logic         [            5:0] cmd_feed_blocks_i,
    input  logic                           cmd_feed_depthwise_i,
    input  logic                           cmd_feed_unit_i,
    input  logic                           cmd_feed_group_odd_i,
    input  logic         [DwPositionW-1:0] cmd_feed_dw_position_i,
    input  logic                           cmd_feed_pair_i,
    input  logic         [            2:0] cmd_feed_kernel_h_i,
    input  logic         [            2:0] cmd_feed_kernel_w_i,
    input  kb_codebook_e                   cmd_feed_codebook_i,
    input  kb_codebook_t                   cmd_feed_entries_i,
    output logic                           feed_cmd_ready_o,
    output logic                           seq_wspad_rd_valid_o,
    output logic                           seq_wspad_rd_buffer_o,
    output logic         [   WgtAddrW-1:0] seq_wspad_rd_addr_o,
    input  logic         [   WgtWordW-1:0] wspad_seq_rd_data_i,
    output logic                           seq_mac_shadow_we_o,
    output logic         [            3:0] seq_mac_shadow_row_o,
    output logic         [   WgtWordW-1:0] seq_mac_shadow_data_o,
    input  logic                           mac_seq_swap_i,
    output logic                           seq_gather_wgt_ready_o,
    input  logic                           gather_seq_pass_pop_i,
    output logic                           seq_cmd_w_free_o,
    output logic                           seq_cmd_w_free_buffer_o
);

  // Every compute in this queue holds a ready W buffer, and there are two of them.
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned SlotW = $clog2(QueueDepth);
  localparam int unsigned RowW = 4;
  localparam int unsigned BlockW = WgtAddrW - RowW;
  localparam int unsigned BlocksW = 6;
  localparam int unsigned HalfW = WgtWordW / 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned IndexW = $clog2(CodebookEntries);
  localparam int unsigned Index2W = 2;
  localparam int unsigned Nibbles = WgtWordW / IndexW;
  localparam int unsigned Fields = WgtWordW / Index2W;
  localparam int unsigned WaitW = $clog2(PopToCopy);

  // A row slot issued in cycle c reads the bank in c, the word is registered at the end of
  // c + 1, and the row is expanded and written into the shadow registers at the end of c + 2.
  // The array copies the shadow block PopToCopy cycles after the pass-start pop, the fixed
  // latency of the gather read stage and the interpolator, which the checker ties to the swap
  // pulse. Row 0 of the next block may land on the copy edge, since the copy takes the old row,
  // and a block counts as ready once its row 15 would land before the copy caused by a pop in
  // this cycle.
  localparam int unsigned ReadToLand = 2;
  localparam logic [WaitW-1:0] CopyWait = WaitW'(PopToCopy - 1 - ReadToLand);
  localparam logic [RowW-1:0] ReadyRow = RowW'(ArrayRows + ReadToLand - PopToCopy);

  typedef struct packed {
    logic                   w_buffer;
    logic [BlocksW-1:0]     blocks;
    logic                   depthwise;
    logic                   unit;
    logic                   group_odd;
    logic [DwPositionW-1:0] dw_position;
    logic                   pair;
    logic [TapW-1:0]        last_tap;
    kb_codebook_e           codebook;
  } feed_cmd_t;

  typedef struct packed {
    logic [RowW-1:0]        row;
    logic                   diagonal;
    logic                   unit;
    logic                   half;
    logic [DwPositionW-1:0] element;
    kb_codebook_e           codebook;
    logic                   last;
  } feed_row_t;

  feed_cmd_t                                   queue_in;
  feed_cmd_t                                   queue_head;
  logic                                        queue_valid;
  logic                                        queue_ready;
  logic                                        queue_pop;
  logic         [QueueCountW-1:0]              queue_count;

  logic                                        entries_room;
  logic                                        entries_write;
  logic                                        entries_release;
  kb_codebook_t                                entries_q       [QueueDepth];
  logic         [      SlotW-1:0]              entries_wr_q;
  logic         [      SlotW-1:0]              entries_rd_q;
  logic         [QueueCountW-1:0]              entries_count_q;

  logic                                        pending_q;
  logic         [      WaitW-1:0]              copy_wait_q;
  logic                                        load_start;

  logic                                        rd_issue;
  logic                                        rd_slot;
  logic                                        rd_busy_q;
  logic         [       RowW-1:0]              rd_row_q;
  logic         [     BlockW-1:0]              rd_block_q;
  logic                                        rd_upper_q;
  logic         [     BlockW-1:0]              rd_block_addr;
  logic         [   WgtAddrW-1:0]              rd_row_addr;
  logic         [   WgtAddrW-1:0]              rd_dw_addr;
  logic                                        rd_last_read;
  logic                                        rd_last_row;
  logic                                        rd_last_block;
  logic         [    BlocksW-1:0]              dw_unit;
  logic         [       TapW-1:0]              dw_tap_q;
  logic                                        dw_second_q;

  feed_row_t                                   row_d;
  logic                                        fetch_valid_q;
  logic                                        fetch_read_q;
  feed_row_t                                   fetch_q;
  logic                                        lookup_valid_q;
  feed_row_t                                   lookup_q;
  logic         [   WgtWordW-1:0]              lookup_word_q;
  kb_codebook_t                                lookup_entries;
  logic         [    Nibbles-1:0][ IndexW-1:0] lookup_nibbles;
  logic         [     Fields-1:0][Index2W-1:0] lookup_fields;
  logic         [  ArrayCols-1:0][ IndexW-1:0] lane_nibble;
  logic         [  ArrayCols-1:0][Index2W-1:0] lane_field;
  logic         [  ArrayCols-1:0][ IndexW-1:0] lane_index;
  logic         [  ArrayCols-1:0][  ByteW-1:0] lane_weight;
  logic                                        lookup_expand;
  logic         [            1:0]              nibble_segment;
  logic         [DwPositionW-1:0]              field_segment;
  logic         [      HalfW-1:0]              wr_vector;
  logic         [   WgtWordW-1:0]              wr_diagonal;
  logic         [   WgtWordW-1:0]              wr_row;

  logic                                        free_q;
  logic                                        free_buffer_q;

  // accepted computes
  assign queue_in.w_buffer    = cmd_feed_w_buffer_i;
  assign queue_in.blocks      = cmd_feed_blocks_i;
  assign queue_in.depthwise   = cmd_feed_depthwise_i;
  assign queue_in.unit        = cmd_feed_unit_i;
  assign queue_in.group_odd   = cmd_feed_group_odd_i;
  assign queue_in.dw_position = cmd_feed_dw_position_i;
  assign queue_in.pair        = cmd_feed_pair_i;
  assign queue_in.last_tap    = TapW'(cmd_feed_kernel_h_i * cmd_feed_kernel_w_i) - 1'b1;
  assign queue_in.codebook    = cmd_feed_codebook_i;

  assign feed_cmd_ready_o     = queue_ready && entries_room;

  kb_fifo #(
      .T    (feed_cmd_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (cmd_feed_valid_i && entries_room),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // The codebook of a compute outlives its queue entry by the two stages behind its last row
  // slot, so it sits in a slot of its own that is released when its last row is written.
  assign entries_room = (entries_count_q != QueueCountW'(QueueDepth));
  assign entries_write = cmd_feed_valid_i && feed_cmd_ready_o;
  assign entries_release = lookup_valid_q && lookup_q.last;

  always_ff @(posedge clk_i) begin
    if (entries_write) begin
      entries_q[entries_wr_q] <= cmd_feed_entries_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_wr_q    <= '0;
      entries_rd_q    <= '0;
      entries_count_q <= '0;
    end else if (cmd_all_clear_i) begin
      entries_wr_q    <= '0;
      entries_rd_q    <= '0;
      entries_count_q <= '0;
    end else begin
      if (entries_write) begin
        entries_wr_q <= entries_wr_q + 1'b1;
      end
      if (entries_release) begin
        entries_rd_q <= entries_rd_q + 1'b1;
      end
      if (entries_write != entries_release) begin
        entries_count_q <= entries_write ? entries_count_q + 1'b1 : entries_count_q - 1'b1;
      end
    end
  end

  // shadow ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      pending_q <= 1'b0;
    end else if (load_start || gather_seq_pass_pop_i) begin
      pending_q <= load_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_wait_q <= '0;
    end else if (cmd_all_clear_i) begin
      copy_wait_q <= '0;
    end else if (gather_seq_pass_pop_i) begin
      copy_wait_q <= CopyWait;
    end else if (copy_wait_q != '0) begin
      copy_wait_q <= copy_wait_q - 1'b1;
    end
  end

  assign seq_gather_wgt_ready_o = pending_q && (!rd_issue || (rd_row_q >= ReadyRow));

  // row slots, one per cycle
  assign load_start = queue_valid && !pending_q && (copy_wait_q == '0);
  assign rd_issue = load_start || rd_busy_q;
  assign rd_last_row = (rd_row_q == '1);
  assign rd_last_block = ({1'b0, rd_block_q} == queue_head.blocks - 1'b1)
      && (rd_upper_q || !queue_head.pair);
  assign queue_pop = rd_issue && rd_last_row && rd_last_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      rd_busy_q <= 1'b0;
    end else if (rd_issue) begin
      rd_busy_q <= !rd_last_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
    end else if (cmd_all_clear_i) begin
      rd_row_q <= '0;
    end else if (rd_issue) begin
      rd_row_q <= rd_row_q + 1'b1;
    end
  end

  // A pair's chunk holds the first group's blocks and then the second group's, and their
  // passes alternate, so block k is followed by block n + k.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_block_q <= '0;
      rd_upper_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      rd_block_q <= '0;
      rd_upper_q <= 1'b0;
    end else if (rd_issue && rd_last_row) begin
      if (rd_last_block) begin
        rd_block_q <= '0;
        rd_upper_q <= 1'b0;
      end else if (queue_head.pair && !rd_upper_q) begin
        rd_upper_q <= 1'b1;
      end else begin
        rd_block_q <= rd_block_q + 1'b1;
        rd_upper_q <= 1'b0;
      end
    end
  end

  assign rd_block_addr = rd_upper_q ? rd_block_q + BlockW'(queue_head.blocks) : rd_block_q;

  // Depthwise elements of 16, 8 or 4 bytes sit two, four or eight to a word as in memory, from
  // the compute's first position on. The group turns over with the tap count.
  assign dw_unit = BlocksW'(rd_block_q) + BlocksW'(queue_head.dw_position);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_tap_q    <= '0;
      dw_second_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      dw_tap_q    <= '0;
      dw_second_q <= 1'b0;
    end else if (rd_issue && rd_last_row) begin
      if (rd_last_block) begin
        dw_tap_q    <= '0;
        dw_second_q <= 1'b0;
      end else if (dw_tap_q == queue_head.last_tap) begin
        dw_tap_q    <= '0;
        dw_second_q <= !dw_second_q;
      end else begin
        dw_tap_q <= dw_tap_q + 1'b1;
      end
    end
  end

  // bank reads: every slot, or the first slot of the two or four rows that a word holds
  always_comb begin
    case (queue_head.codebook)
      CodebookIndex4: begin
        rd_slot      = !rd_row_q[0];
        rd_last_read = (rd_row_q == RowW'(ArrayRows - 2));
        rd_row_addr  = WgtAddrW'({rd_block_addr, rd_row_q[RowW-1:1]});
        rd_dw_addr   = WgtAddrW'(dw_unit[BlocksW-1:2]);
      end
      CodebookIndex2: begin
        rd_slot      = (rd_row_q[1:0] == '0);
        rd_last_read = (rd_row_q == RowW'(ArrayRows - 4));
        rd_row_addr  = WgtAddrW'({rd_block_addr, rd_row_q[RowW-1:2]});
        rd_dw_addr   = WgtAddrW'(dw_unit[BlocksW-1:3]);
      end
      default: begin
        rd_slot      = 1'b1;
        rd_last_read = rd_last_row;
        rd_row_addr  = {rd_block_addr, rd_row_q};
        rd_dw_addr   = WgtAddrW'(dw_unit[BlocksW-1:1]);
      end
    endcase
  end

  // unit blocks are formed here and read nothing
  assign seq_wspad_rd_valid_o = rd_issue && rd_slot && !queue_head.unit;
  assign seq_wspad_rd_buffer_o = queue_head.w_buffer;
  assign seq_wspad_rd_addr_o = queue_head.depthwise ? rd_dw_addr : rd_row_addr;

  // The width travels with every row and the codebook stays in its slot, because the last rows
  // of a block are expanded after the compute has left the queue.
  assign row_d.row = rd_row_q;
  assign row_d.diagonal = queue_head.depthwise || queue_head.unit;
  assign row_d.unit = queue_head.unit;
  assign row_d.half = queue_head.group_odd ^ dw_second_q;
  assign row_d.element = dw_unit[DwPositionW-1:0];
  assign row_d.codebook = queue_head.unit ? CodebookPlain : queue_head.codebook;
  assign row_d.last = queue_pop;

  // fetch and lookup stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q  <= 1'b0;
      fetch_read_q   <= 1'b0;
      lookup_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      fetch_valid_q  <= 1'b0;
      fetch_read_q   <= 1'b0;
      lookup_valid_q <= 1'b0;
    end else begin
      fetch_valid_q  <= rd_issue;
      fetch_read_q   <= seq_wspad_rd_valid_o;
      lookup_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q  <= '0;
      lookup_q <= '0;
    end else begin
      if (rd_issue) begin
        fetch_q <= row_d;
      end
      if (fetch_valid_q) begin
        lookup_q <= fetch_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_read_q) begin
      lookup_word_q <= wspad_seq_rd_data_i;
    end
  end

  // Lane c of row r takes field 32r + c of its block, which lies in the row's half (4-bit) or
  // quarter (2-bit) of the word. A depthwise row takes field c of its element, the word's
  // 16-field segment that the element's position names, and only lanes 0 to 15 reach the
  // diagonal, so only those follow the element.
  assign lookup_nibbles = lookup_word_q;
  assign lookup_fields  = lookup_word_q;
  assign lookup_entries = entries_q[entries_rd_q];
  assign lookup_expand  = (lookup_q.codebook != CodebookPlain);
  assign nibble_segment = lookup_q.diagonal ? lookup_q.element[1:0] : {lookup_q.row[0], 1'b0};
  assign field_segment  = lookup_q.diagonal ? lookup_q.element : {lookup_q.row[1:0], 1'b0};

  always_comb begin
    for (int unsigned c = 0; c < ArrayCols; c++) begin
      if (c < ChanPerGroup) begin
        lane_nibble[c] = lookup_nibbles[ChanPerGroup*nibble_segment+c];
        lane_field[c]  = lookup_fields[ChanPerGroup*field_segment+c];
      end else begin
        lane_nibble[c] = lookup_nibbles[ArrayCols*lookup_q.row[0]+c];
        lane_field[c]  = lookup_fields[ArrayCols*lookup_q.row[1:0]+c];
      end
      lane_index[c]  = (lookup_q.codebook == CodebookIndex4) ? lane_nibble[c] : IndexW'(lane_field[c]);
      lane_weight[c] = lookup_entries[lane_index[c]];
    end
  end

  // diagonal row: weight of channel r in column r of its accumulator half, zeros elsewhere
  always_comb begin
    if (lookup_q.unit) begin
      wr_vector = {ChanPerGroup{ByteW'(1)}};
    end else if (lookup_expand) begin
      wr_vector = lane_weight[ChanPerGroup-1:0];
    end else if (lookup_q.element[0]) begin
      wr_vector = lookup_word_q[WgtWordW-1:HalfW];
    end else begin
      wr_vector = lookup_word_q[HalfW-1:0];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < ArrayCols; c++) begin
      if ((RowW'(c) == lookup_q.row) && ((c >= ChanPerGroup) == lookup_q.half)) begin
        wr_diagonal[ByteW*c+:ByteW] = wr_vector[ByteW*RowW'(c)+:ByteW];
      end else begin
        wr_diagonal[ByteW*c+:ByteW] = '0;
      end
    end
  end

  assign wr_row = lookup_expand ? lane_weight : lookup_word_q;

  assign seq_mac_shadow_we_o = lookup_valid_q;
  assign seq_mac_shadow_row_o = lookup_q.row;
  assign seq_mac_shadow_data_o = lookup_q.diagonal ? wr_diagonal : wr_row;

  // W buffer release after its last bank read, none for a unit block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      free_q <= 1'b0;
    end else begin
      free_q <= rd_issue && rd_last_block && rd_last_read && !queue_head.unit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_buffer_q <= 1'b0;
    end else if (rd_issue && rd_last_block && rd_last_read) begin
      free_buffer_q <= queue_head.w_buffer;
    end
  end

  assign seq_cmd_w_free_o = free_q;
  assign seq_cmd_w_free_buffer_o = free_buffer_q;

  // The copy time is known from the pop, so the swap pulse is only checked, not used.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{queue_count, mac_seq_swap_i};
  // verilator lint_on UNUSEDSIGNAL

endmodule
