module kb_dma_wr
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          cmd_all_clear_i,
    input  logic                          drain_i,
    input  logic                          run_i,
    // stores and their data
    input  logic                          cmd_dma_store_valid_i,
    input  kb_store_t                     cmd_dma_store_i,
    output logic                          dma_cmd_store_ready_o,
    input  logic                          vpu_dma_store_valid_i,
    input  kb_store_word_t                vpu_dma_store_i,
    output logic                          vpu_dma_store_ready_o,
    output logic                          dma_cmd_store_done_o,
    // AXI write channels
    output logic                          axi_awvalid_o,
    input  logic                          axi_awready_i,
    output logic           [AxiAddrW-1:0] axi_awaddr_o,
    output logic           [ AxiLenW-1:0] axi_awlen_o,
    output logic                          axi_wvalid_o,
    input  logic                          axi_wready_i,
    output logic           [AxiDataW-1:0] axi_wdata_o,
    output logic           [AxiStrbW-1:0] axi_wstrb_o,
    output logic                          axi_wlast_o,
    input  logic                          axi_bvalid_i,
    output logic                          axi_bready_o,
    input  logic           [         1:0] axi_bresp_i,
    output logic                          error_o,
    output logic                          outstanding_o,
    output logic                          pending_o
);

  localparam int unsigned QueueW = $clog2(WriteBurstsMax + 1);

  logic                           walk_clear;
  logic                           walk_box_ready;
  logic                           walk_valid;
  kb_dma_burst_t                  walk_burst;
  logic                           walk_ready;
  logic                           walk_busy;
  logic                           needs_run;

  kb_dma_aw_t                     aw_in;
  logic                           aw_in_ready;
  logic                           aw_valid;
  kb_dma_aw_t                     aw_head;
  logic                           aw_pop;
  logic                           aw_shown_q;
  logic                           aw_fire;
  logic                           aw_phantom;
  logic                           aw_drop;
  logic             [        1:0] aw_count;

  kb_dma_pack_run_t               run_in;
  logic                           run_in_ready;
  logic                           run_valid;
  kb_dma_pack_run_t               run_head;
  logic                           run_pop;
  logic             [        3:0] run_count;
  logic                           pack_busy;

  logic                           pack_valid;
  kb_dma_wbeat_t                  pack_beat;
  logic                           beat_in_ready;
  logic                           beat_valid;
  kb_dma_wbeat_t                  beat_head;
  logic                           beat_pop;
  logic             [        2:0] beat_count;

  logic                           len_valid;
  logic             [AxiLenW-1:0] len_head;
  logic                           len_pop;
  logic             [ QueueW-1:0] len_count;
  logic             [AxiLenW-1:0] w_beat_q;
  logic                           w_valid_q;
  kb_dma_wbeat_t                  w_q;
  logic                           w_last_q;
  logic                           w_load;

  kb_dma_bresp_t                  resp_in;
  logic                           resp_in_ready;
  logic                           resp_valid;
  kb_dma_bresp_t                  resp_head;
  logic                           resp_pop;
  logic             [ QueueW-1:0] resp_count;
  logic                           b_fire;
  logic                           done_q;
  logic                           unused_len_ready;
  logic                           unused_resp_low;
  logic                           unused_burst;

  // box walker
  assign walk_clear = cmd_all_clear_i || drain_i;
  assign dma_cmd_store_ready_o = run_i && !drain_i && walk_box_ready;

  kb_dma_walk #(
      .Elements(1'b0)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (walk_clear),
      .box_valid_i  (cmd_dma_store_valid_i && run_i && !drain_i),
      .box_i        (cmd_dma_store_i.box),
      .box_tag_i    ('0),
      .box_ready_o  (walk_box_ready),
      .split_free_i ('0),
      .burst_valid_o(walk_valid),
      .burst_o      (walk_burst),
      .burst_ready_i(walk_ready),
      .busy_o       (walk_busy)
  );

  // only the run shape and the address matter for a store
  assign unused_burst = ^walk_burst;
  assign needs_run = walk_burst.run_first && !walk_burst.empty;
  assign walk_ready = aw_in_ready && (run_in_ready || !needs_run);

  assign aw_in.addr = walk_burst.addr;
  assign aw_in.len = walk_burst.len;
  assign aw_in.store_last = walk_burst.box_last;
  assign aw_in.empty = walk_burst.empty;

  assign run_in.offset = walk_burst.addr[BeatW-1:0];
  assign run_in.elem_size = walk_burst.elem_size;
  assign run_in.last_size = walk_burst.last_size;
  assign run_in.last_index = walk_burst.run_count - 1'b1;

  // write address queue
  kb_fifo #(
      .T    (kb_dma_aw_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (walk_valid && walk_ready),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  // an empty store only takes its place in the response order
  assign axi_awvalid_o = aw_valid && !aw_head.empty && resp_in_ready && run_i
      && (!drain_i || aw_shown_q);
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign aw_phantom = aw_valid && aw_head.empty && resp_in_ready && !drain_i;
  assign aw_drop = aw_valid && drain_i && !aw_shown_q;
  assign aw_pop = aw_fire || aw_phantom || aw_drop;
  assign axi_awaddr_o = {aw_head.addr[AxiAddrW-1:4], 4'b0000};
  assign axi_awlen_o = aw_head.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      aw_shown_q <= 1'b0;
    end else begin
      aw_shown_q <= axi_awvalid_o && !axi_awready_i;
    end
  end

  // element runs and packing
  kb_fifo #(
      .T    (kb_dma_pack_run_t),
      .Depth(8)
  ) u_run_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (walk_valid && walk_ready && needs_run),
      .in_ready_o (run_in_ready),
      .in_data_i  (run_in),
      .out_valid_o(run_valid),
      .out_ready_i(run_pop),
      .out_data_o (run_head),
      .count_o    (run_count)
  );

  kb_dma_wr_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (cmd_all_clear_i),
      .hold_i      (drain_i),
      .run_valid_i (run_valid),
      .run_i       (run_head),
      .run_ready_o (run_pop),
      .word_valid_i(vpu_dma_store_valid_i),
      .word_i      (vpu_dma_store_i),
      .word_ready_o(vpu_dma_store_ready_o),
      .beat_valid_o(pack_valid),
      .beat_o      (pack_beat),
      .beat_ready_i(beat_in_ready),
      .busy_o      (pack_busy)
  );

  kb_fifo #(
      .T    (kb_dma_wbeat_t),
      .Depth(4)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (pack_valid),
      .in_ready_o (beat_in_ready),
      .in_data_i  (pack_beat),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  // burst lengths of the addresses already on the bus
  kb_fifo #(
      .T    (logic [AxiLenW-1:0]),
      .Depth(WriteBurstsMax)
  ) u_len_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (aw_fire),
      .in_ready_o (unused_len_ready),
      .in_data_i  (aw_head.len),
      .out_valid_o(len_valid),
      .out_ready_i(len_pop),
      .out_data_o (len_head),
      .count_o    (len_count)
  );

  // W register, strobes off for data a drain no longer has
  assign w_load   = len_valid && (beat_valid || drain_i) && (!w_valid_q || axi_wready_i);
  assign beat_pop = w_load && beat_valid;
  assign len_pop  = w_load && (w_beat_q == len_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else if (cmd_all_clear_i) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= len_pop ? '0 : w_beat_q + 1'b1;
      end else if (axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q.data <= beat_valid ? beat_head.data : '0;
      w_q.strb <= beat_valid ? beat_head.strb : '0;
      w_last_q <= len_pop;
    end
  end

  assign axi_wvalid_o = w_valid_q;
  assign axi_wdata_o = w_q.data;
  assign axi_wstrb_o = w_q.strb;
  assign axi_wlast_o = w_last_q;

  // responses in address order, one ID
  assign resp_in.store_last = aw_head.store_last;
  assign resp_in.empty = aw_head.empty;

  kb_fifo #(
      .T    (kb_dma_bresp_t),
      .Depth(WriteBurstsMax)
  ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (aw_fire || aw_phantom),
      .in_ready_o (resp_in_ready),
      .in_data_i  (resp_in),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_pop),
      .out_data_o (resp_head),
      .count_o    (resp_count)
  );

  assign axi_bready_o = run_i && !(resp_valid && resp_head.empty);
  assign b_fire = axi_bvalid_i && axi_bready_o;
  assign resp_pop = resp_valid && (resp_head.empty || b_fire);
  assign error_o = b_fire && axi_bresp_i[1];
  assign unused_resp_low = axi_bresp_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= resp_pop && resp_head.store_last && !error_o && !drain_i && !cmd_all_clear_i;
    end
  end

  assign dma_cmd_store_done_o = done_q && !drain_i;
  assign outstanding_o = (aw_count != '0) || (len_count != '0) || w_valid_q || (resp_count != '0);
  assign pending_o = walk_busy || (run_count != '0) || pack_busy || (beat_count != '0);

endmodule
