module kb_tile_seq_feed
  import kb_pkg::*;
#(
    parameter int unsigned PopToCopy = 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                cmd_all_clear_i,
    input  logic                cmd_feed_valid_i,
    input  logic                cmd_feed_w_buffer_i,
    input  logic [         5:0] cmd_feed_blocks_i,
    input  logic                cmd_feed_depthwise_i,
    input  logic                cmd_feed_unit_i,
    input  logic                cmd_feed_group_odd_i,
    input  logic                cmd_feed_pair_i,
    input  logic [         2:0] cmd_feed_kernel_h_i,
    input  logic [         2:0] cmd_feed_kernel_w_i,
    output logic                feed_cmd_ready_o,
    output logic                seq_wspad_rd_valid_o,
    output logic                seq_wspad_rd_buffer_o,
    output logic [WgtAddrW-1:0] seq_wspad_rd_addr_o,
    input  logic [WgtWordW-1:0] wspad_seq_rd_data_i,
    output logic                seq_mac_shadow_we_o,
    output logic [         3:0] seq_mac_shadow_row_o,
    output logic [WgtWordW-1:0] seq_mac_shadow_data_o,
    input  logic                mac_seq_swap_i,
    output logic                seq_gather_wgt_ready_o,
    input  logic                gather_seq_pass_pop_i,
    output logic                seq_cmd_w_free_o,
    output logic                seq_cmd_w_free_buffer_o
);

  // Every compute in this queue holds a ready W buffer, and there are two of them.
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned RowW = 4;
  localparam int unsigned BlockW = WgtAddrW - RowW;
  localparam int unsigned BlocksW = 6;
  localparam int unsigned HalfW = WgtWordW / 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned WaitW = $clog2(PopToCopy);

  // The array copies the shadow block PopToCopy cycles after the pass-start pop, the fixed
  // latency of the gather read stage and the interpolator, which the checker ties to the swap
  // pulse. Reads of the next block start one cycle before the copy, because a row lands a
  // cycle after its read and a row landing in the copy cycle is not copied. A block counts as
  // ready once its row 15 would land before the copy caused by a pop in this cycle.
  localparam logic [WaitW-1:0] CopyWait = WaitW'(PopToCopy - 2);
  localparam logic [RowW-1:0] ReadyRow = RowW'(ArrayRows + 1 - PopToCopy);

  typedef struct packed {
    logic               w_buffer;
    logic [BlocksW-1:0] blocks;
    logic               depthwise;
    logic               unit;
    logic               group_odd;
    logic               pair;
    logic [TapW-1:0]    last_tap;
  } feed_cmd_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic            diagonal;
    logic            unit;
    logic            upper;
    logic            half;
  } feed_write_t;

  feed_cmd_t                     queue_in;
  feed_cmd_t                     queue_head;
  logic                          queue_valid;
  logic                          queue_pop;
  logic        [QueueCountW-1:0] queue_count;

  logic                          pending_q;
  logic        [      WaitW-1:0] copy_wait_q;
  logic                          load_start;

  logic                          rd_issue;
  logic                          rd_busy_q;
  logic        [       RowW-1:0] rd_row_q;
  logic        [     BlockW-1:0] rd_block_q;
  logic                          rd_upper_q;
  logic        [     BlockW-1:0] rd_block_addr;
  logic                          rd_last_row;
  logic                          rd_last_block;
  logic        [    BlocksW-1:0] dw_unit;
  logic        [       TapW-1:0] dw_tap_q;
  logic                          dw_second_q;

  logic                          wr_valid_q;
  feed_write_t                   wr_d;
  feed_write_t                   wr_q;
  logic        [      HalfW-1:0] wr_vector;
  logic        [   WgtWordW-1:0] wr_diagonal;

  logic                          free_q;
  logic                          free_buffer_q;

  // accepted computes
  assign queue_in.w_buffer  = cmd_feed_w_buffer_i;
  assign queue_in.blocks    = cmd_feed_blocks_i;
  assign queue_in.depthwise = cmd_feed_depthwise_i;
  assign queue_in.unit      = cmd_feed_unit_i;
  assign queue_in.group_odd = cmd_feed_group_odd_i;
  assign queue_in.pair      = cmd_feed_pair_i;
  assign queue_in.last_tap  = TapW'(cmd_feed_kernel_h_i * cmd_feed_kernel_w_i) - 1'b1;

  kb_fifo #(
      .T    (feed_cmd_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (cmd_feed_valid_i),
      .in_ready_o (feed_cmd_ready_o),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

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

  // weight bank reads, one row per cycle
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

  // Depthwise vectors sit two to a word in block order, the first one in the high half when
  // the compute starts with an odd group. The group turns over with the tap count.
  assign dw_unit = BlocksW'(rd_block_q) + BlocksW'(queue_head.group_odd);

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

  // unit blocks are formed here and read nothing
  assign seq_wspad_rd_valid_o = rd_issue && !queue_head.unit;
  assign seq_wspad_rd_buffer_o = queue_head.w_buffer;
  assign seq_wspad_rd_addr_o   = queue_head.depthwise ?
      WgtAddrW'(dw_unit[BlocksW-1:1]) : {rd_block_addr, rd_row_q};

  // shadow writes, straight from the bank output
  assign wr_d.row = rd_row_q;
  assign wr_d.diagonal = queue_head.depthwise || queue_head.unit;
  assign wr_d.unit = queue_head.unit;
  assign wr_d.upper = dw_unit[0];
  assign wr_d.half = queue_head.group_odd ^ dw_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else if (rd_issue) begin
      wr_q <= wr_d;
    end
  end

  // diagonal row: weight of channel r in column r of its accumulator half, zeros elsewhere
  always_comb begin
    if (wr_q.unit) begin
      wr_vector = {ChanPerGroup{ByteW'(1)}};
    end else if (wr_q.upper) begin
      wr_vector = wspad_seq_rd_data_i[WgtWordW-1:HalfW];
    end else begin
      wr_vector = wspad_seq_rd_data_i[HalfW-1:0];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < ArrayCols; c++) begin
      if ((RowW'(c) == wr_q.row) && ((c >= ChanPerGroup) == wr_q.half)) begin
        wr_diagonal[ByteW*c+:ByteW] = wr_vector[ByteW*RowW'(c)+:ByteW];
      end else begin
        wr_diagonal[ByteW*c+:ByteW] = '0;
      end
    end
  end

  assign seq_mac_shadow_we_o   = wr_valid_q;
  assign seq_mac_shadow_row_o  = wr_q.row;
  assign seq_mac_shadow_data_o = wr_q.diagonal ? wr_diagonal : wspad_seq_rd_data_i;

  // W buffer release after its last read, none for a unit block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      free_q <= 1'b0;
    end else begin
      free_q <= queue_pop && !queue_head.unit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_buffer_q <= 1'b0;
    end else if (queue_pop) begin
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
