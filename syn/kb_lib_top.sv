module kb_lib_top (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         req_i,
    input  logic         we_i,
    input  logic [ 11:0] addr_i,
    input  logic [127:0] wdata_i,
    input  logic         out_ready_i,
    output logic         in_ready_o,
    output logic         out_valid_o,
    output logic [127:0] rdata_o
);

  localparam int unsigned QueueW = 112;

  typedef struct packed {
    logic [7:0]  tag;
    logic [15:0] data;
  } item_t;

  logic                    rst_n;
  logic  [          127:0] act_rdata;
  logic  [          255:0] wgt_rdata;
  logic  [         1023:0] acc_rdata;
  logic  [     QueueW-1:0] queue_rdata;
  logic  [          127:0] small_rdata;
  logic  [     QueueW-1:0] fifo_data;
  logic                    small_valid;
  logic                    small_ready;
  item_t                   small_data;
  logic  [  $clog2(5)-1:0] small_count;
  logic  [$clog2(513)-1:0] fifo_count;

  kb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  kb_ram_sp #(
      .Depth(1024),
      .Width(128)
  ) u_act_bank (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[9:0]),
      .wdata_i(wdata_i),
      .rdata_o(act_rdata)
  );

  kb_ram_sp #(
      .Depth(512),
      .Width(256)
  ) u_wgt_bank (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[8:0]),
      .wdata_i({wdata_i, ~wdata_i}),
      .rdata_o(wgt_rdata)
  );

  kb_ram_sp #(
      .Depth(64),
      .Width(1024)
  ) u_acc_bank (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[5:0]),
      .wdata_i({8{wdata_i}}),
      .rdata_o(acc_rdata)
  );

  kb_ram_1r1w #(
      .Depth(512),
      .Width(QueueW)
  ) u_queue (
      .clk_i    (clk_i),
      .rd_en_i  (req_i && !we_i),
      .rd_addr_i(addr_i[8:0]),
      .rd_data_o(queue_rdata),
      .wr_en_i  (req_i && we_i),
      .wr_addr_i(addr_i[11:3]),
      .wr_data_i(wdata_i[QueueW-1:0])
  );

  kb_ram_1r1w #(
      .Depth(16),
      .Width(128)
  ) u_small (
      .clk_i    (clk_i),
      .rd_en_i  (req_i && !we_i),
      .rd_addr_i(addr_i[3:0]),
      .rd_data_o(small_rdata),
      .wr_en_i  (req_i && we_i),
      .wr_addr_i(addr_i[7:4]),
      .wr_data_i(wdata_i)
  );

  kb_fifo #(
      .T    (item_t),
      .Depth(4)
  ) u_small_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clr_i      (1'b0),
      .in_valid_i (req_i),
      .in_ready_o (small_ready),
      .in_data_i  (wdata_i[23:0]),
      .out_valid_o(small_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (small_data),
      .count_o    (small_count)
  );

  kb_fifo #(
      .T    (logic [QueueW-1:0]),
      .Depth(512)
  ) u_queue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clr_i      (we_i && !req_i),
      .in_valid_i (req_i && small_valid),
      .in_ready_o (in_ready_o),
      .in_data_i  (wdata_i[QueueW-1:0]),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  // fold every read port into the output so that nothing is pruned
  always_comb begin
    rdata_o = act_rdata ^ wgt_rdata[127:0] ^ wgt_rdata[255:128] ^ small_rdata;
    for (int i = 0; i < 8; i++) begin
      rdata_o ^= acc_rdata[128*i+:128];
    end
    rdata_o[QueueW-1:0] ^= queue_rdata ^ fifo_data;
    rdata_o[23:0] ^= small_data;
    rdata_o[127:114] ^= {small_ready, small_count, fifo_count};
  end

endmodule
