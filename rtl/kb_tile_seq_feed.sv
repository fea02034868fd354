module kb_tile_seq_feed
  import kb_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                cmd_all_clear_i,
  input  logic                cmd_feed_valid_i,
  input  logic                cmd_feed_w_buffer_i,
  input  logic [         5:0] cmd_feed_blocks_i,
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

  typedef struct packed {
    logic               w_buffer;
    logic [BlocksW-1:0] blocks;
  } feed_cmd_t;

  typedef enum logic [1:0] {
    ShadowFree,
    ShadowLoading,
    ShadowFull,
    ShadowClaimed
  } shadow_e;

  feed_cmd_t                   queue_in;
  feed_cmd_t                   queue_head;
  logic                        queue_valid;
  logic                        queue_pop;
  logic      [QueueCountW-1:0] queue_count;

  shadow_e                     shadow_q;
  shadow_e                     shadow_d;
  logic                        load_start;

  logic                        rd_issue;
  logic                        rd_busy_q;
  logic      [       RowW-1:0] rd_row_q;
  logic      [     BlockW-1:0] rd_block_q;
  logic                        rd_last_row;
  logic                        rd_last_block;

  logic                        wr_valid_q;
  logic      [       RowW-1:0] wr_row_q;
  logic                        wr_last;

  logic                        free_q;
  logic                        free_buffer_q;

  // accepted computes
  assign queue_in.w_buffer = cmd_feed_w_buffer_i;
  assign queue_in.blocks   = cmd_feed_blocks_i;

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

  // weight bank reads, one row per cycle
  assign load_start = queue_valid
      && ((shadow_q == ShadowFree) || ((shadow_q == ShadowClaimed) && mac_seq_swap_i));
  assign rd_issue = load_start || rd_busy_q;
  assign rd_last_row = (rd_row_q == '1);
  assign rd_last_block = ({1'b0, rd_block_q} == queue_head.blocks - 1'b1);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_block_q <= '0;
    end else if (cmd_all_clear_i) begin
      rd_block_q <= '0;
    end else if (rd_issue && rd_last_row) begin
      rd_block_q <= rd_last_block ? '0 : rd_block_q + 1'b1;
    end
  end

  assign seq_wspad_rd_valid_o  = rd_issue;
  assign seq_wspad_rd_buffer_o = queue_head.w_buffer;
  assign seq_wspad_rd_addr_o   = {rd_block_q, rd_row_q};

  // shadow writes, straight from the bank output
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
      wr_row_q <= '0;
    end else if (rd_issue) begin
      wr_row_q <= rd_row_q;
    end
  end

  assign wr_last = wr_valid_q && (wr_row_q == '1);

  assign seq_mac_shadow_we_o = wr_valid_q;
  assign seq_mac_shadow_row_o = wr_row_q;
  assign seq_mac_shadow_data_o = wspad_seq_rd_data_i;

  // shadow block ownership
  always_comb begin
    shadow_d = shadow_q;
    unique case (shadow_q)
      ShadowFree: begin
        if (load_start) begin
          shadow_d = ShadowLoading;
        end
      end
      ShadowLoading: begin
        if (wr_last) begin
          shadow_d = gather_seq_pass_pop_i ? ShadowClaimed : ShadowFull;
        end
      end
      ShadowFull: begin
        if (gather_seq_pass_pop_i) begin
          shadow_d = ShadowClaimed;
        end
      end
      ShadowClaimed: begin
        if (mac_seq_swap_i) begin
          shadow_d = load_start ? ShadowLoading : ShadowFree;
        end
      end
      default: shadow_d = ShadowFree;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ShadowFree;
    end else if (cmd_all_clear_i) begin
      shadow_q <= ShadowFree;
    end else begin
      shadow_q <= shadow_d;
    end
  end

  // Ready is raised in the cycle of the last row write. A pass start popped in that cycle
  // reaches the array at least two cycles later, after the row has landed.
  assign seq_gather_wgt_ready_o = (shadow_q == ShadowFull)
      || ((shadow_q == ShadowLoading) && wr_last);

  // W buffer release after its last read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      free_q <= 1'b0;
    end else begin
      free_q <= queue_pop;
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

  // occupancy is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_count;
  assign unused_count = ^queue_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
