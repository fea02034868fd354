module kb_dma
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             cmd_all_clear_i,
    input  logic                             cmd_all_abort_i,
    // AXI read address
    output logic                             axi_arvalid_o,
    input  logic                             axi_arready_i,
    output logic           [     AxiIdW-1:0] axi_arid_o,
    output logic           [   AxiAddrW-1:0] axi_araddr_o,
    output logic           [    AxiLenW-1:0] axi_arlen_o,
    output logic           [            2:0] axi_arsize_o,
    output logic           [            1:0] axi_arburst_o,
    output logic                             axi_arlock_o,
    output logic           [            3:0] axi_arcache_o,
    output logic           [            2:0] axi_arprot_o,
    // AXI read data
    input  logic                             axi_rvalid_i,
    output logic                             axi_rready_o,
    input  logic           [     AxiIdW-1:0] axi_rid_i,
    input  logic           [   AxiDataW-1:0] axi_rdata_i,
    input  logic           [            1:0] axi_rresp_i,
    input  logic                             axi_rlast_i,
    // AXI write address
    output logic                             axi_awvalid_o,
    input  logic                             axi_awready_i,
    output logic           [     AxiIdW-1:0] axi_awid_o,
    output logic           [   AxiAddrW-1:0] axi_awaddr_o,
    output logic           [    AxiLenW-1:0] axi_awlen_o,
    output logic           [            2:0] axi_awsize_o,
    output logic           [            1:0] axi_awburst_o,
    output logic                             axi_awlock_o,
    output logic           [            3:0] axi_awcache_o,
    output logic           [            2:0] axi_awprot_o,
    // AXI write data
    output logic                             axi_wvalid_o,
    input  logic                             axi_wready_i,
    output logic           [   AxiDataW-1:0] axi_wdata_o,
    output logic           [   AxiStrbW-1:0] axi_wstrb_o,
    output logic                             axi_wlast_o,
    // AXI write response
    input  logic                             axi_bvalid_i,
    output logic                             axi_bready_o,
    input  logic           [     AxiIdW-1:0] axi_bid_i,
    input  logic           [            1:0] axi_bresp_i,
    // descriptor fetch
    input  logic                             cmd_dma_desc_valid_i,
    input  logic           [   AxiAddrW-1:0] cmd_dma_desc_addr_i,
    input  logic           [CmdReadLenW-1:0] cmd_dma_desc_len_i,
    input  logic           [CmdReadTagW-1:0] cmd_dma_desc_tag_i,
    output logic                             dma_cmd_desc_ready_o,
    output logic                             dma_cmd_desc_valid_o,
    output logic           [   AxiDataW-1:0] dma_cmd_desc_data_o,
    output logic                             dma_cmd_desc_last_o,
    output logic           [CmdReadTagW-1:0] dma_cmd_desc_tag_o,
    // loads
    input  logic           [LoadClasses-1:0] cmd_dma_load_valid_i,
    input  kb_load_t       [LoadClasses-1:0] cmd_dma_load_i,
    output logic           [LoadClasses-1:0] dma_cmd_load_ready_o,
    output logic           [LoadClasses-1:0] dma_cmd_load_done_o,
    // stores
    input  logic                             cmd_dma_store_valid_i,
    input  kb_store_t                        cmd_dma_store_i,
    output logic                             dma_cmd_store_ready_o,
    input  logic                             vpu_dma_store_valid_i,
    input  kb_store_word_t                   vpu_dma_store_i,
    output logic                             vpu_dma_store_ready_o,
    output logic                             dma_cmd_store_done_o,
    // gather line reads
    input  logic                             gather_dma_line_valid_i,
    input  logic           [   AxiAddrW-1:0] gather_dma_line_addr_i,
    input  logic                             gather_dma_line_beats_i,
    input  logic           [            5:0] gather_dma_line_tag_i,
    output logic                             gather_dma_line_ready_o,
    output logic                             dma_gather_line_valid_o,
    output logic           [            5:0] dma_gather_line_tag_o,
    output logic                             dma_gather_line_beat_o,
    output logic           [   AxiDataW-1:0] dma_gather_line_data_o,
    // on-chip writes
    output logic                             dma_spad_wr_valid_o,
    output kb_dma_wr_t                       dma_spad_wr_o,
    // status
    output logic                             dma_cmd_error_o,
    output logic                             dma_cmd_error_write_o,
    output logic                             dma_cmd_idle_o,
    output logic           [            4:0] dma_host_reads_o
);

  localparam int unsigned BulkCountW = $clog2(ReadIds + 1);

  logic                                                 run_q;
  logic                                                 drain_q;
  logic                                                 error_q;
  logic                                                 error_pulse_q;
  logic                                                 error_write_q;
  logic                                                 rd_error;
  logic                                                 wr_error;

  logic               [LoadClasses-1:0]                 load_burst_valid;
  kb_dma_load_burst_t [LoadClasses-1:0]                 load_burst;
  logic               [LoadClasses-1:0]                 load_burst_ready;
  logic               [LoadClasses-1:0]                 load_busy;
  kb_dma_slot_map_t   [LoadClasses-1:0][ LoadSlots-1:0] slot_map;
  logic               [LoadClasses-1:0][SplitSlots-1:0] split_free;
  logic               [LoadClasses-1:0]                 complete;
  logic               [  LoadSlotW-1:0]                 complete_slot;

  logic                                                 alloc_valid;
  logic               [        IdW-1:0]                 alloc_id;
  kb_dma_ctx_t                                          alloc_ctx;
  logic               [    ReadIds-1:0]                 release_ids;
  logic                                                 rd_outstanding;
  logic                                                 rd_pending;
  logic                                                 rd_ctx_busy;
  logic                                                 rd_out_busy;
  logic               [ BulkCountW-1:0]                 bulk_count;
  logic                                                 op_valid;
  kb_dma_rd_op_t                                        op;

  logic                                                 wr_outstanding;
  logic                                                 wr_pending;
  logic                                                 unused_status;
  logic                                                 read_start;
  logic                                                 read_end;
  logic               [ BulkCountW-1:0]                 reads_q;

  // no transfer until the first clock after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // error and abort drain
  // The first error since the clear is reported even when an abort drain already runs,
  // because the command processor records it at the end of that drain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      error_q <= 1'b0;
      error_pulse_q <= 1'b0;
      error_write_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      drain_q <= 1'b0;
      error_q <= 1'b0;
      error_pulse_q <= 1'b0;
      error_write_q <= 1'b0;
    end else begin
      drain_q <= drain_q || rd_error || wr_error || cmd_all_abort_i;
      error_q <= error_q || rd_error || wr_error;
      error_pulse_q <= (rd_error || wr_error) && !error_q;
      if ((rd_error || wr_error) && !error_q) begin
        error_write_q <= !rd_error;
      end
    end
  end

  assign dma_cmd_error_o = error_pulse_q;
  assign dma_cmd_error_write_o = error_pulse_q && error_write_q;

  // load walkers, one per class
  for (genvar c = 0; c < LoadClasses; c++) begin : g_load
    kb_dma_rd_gen u_rd_gen (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cmd_all_clear_i(cmd_all_clear_i),
        .drain_i        (drain_q),
        .run_i          (run_q),
        .load_valid_i   (cmd_dma_load_valid_i[c]),
        .load_i         (cmd_dma_load_i[c]),
        .load_ready_o   (dma_cmd_load_ready_o[c]),
        .burst_valid_o  (load_burst_valid[c]),
        .burst_o        (load_burst[c]),
        .burst_ready_i  (load_burst_ready[c]),
        .split_free_i   (split_free[c]),
        .complete_i     (complete[c]),
        .complete_slot_i(complete_slot),
        .slot_map_o     (slot_map[c]),
        .load_done_o    (dma_cmd_load_done_o[c]),
        .busy_o         (load_busy[c])
    );
  end

  // read requests and IDs
  kb_dma_rd_arb u_rd_arb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .drain_i                (drain_q),
      .run_i                  (run_q),
      .cmd_dma_desc_valid_i   (cmd_dma_desc_valid_i),
      .cmd_dma_desc_addr_i    (cmd_dma_desc_addr_i),
      .cmd_dma_desc_len_i     (cmd_dma_desc_len_i),
      .cmd_dma_desc_tag_i     (cmd_dma_desc_tag_i),
      .dma_cmd_desc_ready_o   (dma_cmd_desc_ready_o),
      .gather_dma_line_valid_i(gather_dma_line_valid_i),
      .gather_dma_line_addr_i (gather_dma_line_addr_i),
      .gather_dma_line_beats_i(gather_dma_line_beats_i),
      .gather_dma_line_tag_i  (gather_dma_line_tag_i),
      .gather_dma_line_ready_o(gather_dma_line_ready_o),
      .load_valid_i           (load_burst_valid),
      .load_i                 (load_burst),
      .load_ready_o           (load_burst_ready),
      .axi_arvalid_o          (axi_arvalid_o),
      .axi_arready_i          (axi_arready_i),
      .axi_arid_o             (axi_arid_o),
      .axi_araddr_o           (axi_araddr_o),
      .axi_arlen_o            (axi_arlen_o),
      .alloc_valid_o          (alloc_valid),
      .alloc_id_o             (alloc_id),
      .alloc_ctx_o            (alloc_ctx),
      .release_i              (release_ids),
      .outstanding_o          (rd_outstanding),
      .pending_o              (rd_pending),
      .bulk_count_o           (bulk_count)
  );

  assign axi_arsize_o  = 3'(BeatW);
  assign axi_arburst_o = 2'b01;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o  = 3'b000;

  // read data, element assembly
  kb_dma_rd_ctx u_rd_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_all_clear_i(cmd_all_clear_i),
      .drain_i        (drain_q),
      .run_i          (run_q),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .alloc_valid_i  (alloc_valid),
      .alloc_id_i     (alloc_id),
      .alloc_ctx_i    (alloc_ctx),
      .release_o      (release_ids),
      .split_free_o   (split_free),
      .op_valid_o     (op_valid),
      .op_o           (op),
      .error_o        (rd_error),
      .busy_o         (rd_ctx_busy)
  );

  kb_dma_rd_out u_rd_out (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .drain_i                (drain_q),
      .op_valid_i             (op_valid),
      .op_i                   (op),
      .slot_map_i             (slot_map),
      .dma_cmd_desc_valid_o   (dma_cmd_desc_valid_o),
      .dma_cmd_desc_data_o    (dma_cmd_desc_data_o),
      .dma_cmd_desc_last_o    (dma_cmd_desc_last_o),
      .dma_cmd_desc_tag_o     (dma_cmd_desc_tag_o),
      .dma_gather_line_valid_o(dma_gather_line_valid_o),
      .dma_gather_line_tag_o  (dma_gather_line_tag_o),
      .dma_gather_line_beat_o (dma_gather_line_beat_o),
      .dma_gather_line_data_o (dma_gather_line_data_o),
      .dma_spad_wr_valid_o    (dma_spad_wr_valid_o),
      .dma_spad_wr_o          (dma_spad_wr_o),
      .complete_o             (complete),
      .complete_slot_o        (complete_slot),
      .busy_o                 (rd_out_busy)
  );

  // store side
  kb_dma_wr u_wr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cmd_all_clear_i      (cmd_all_clear_i),
      .drain_i              (drain_q),
      .run_i                (run_q),
      .cmd_dma_store_valid_i(cmd_dma_store_valid_i),
      .cmd_dma_store_i      (cmd_dma_store_i),
      .dma_cmd_store_ready_o(dma_cmd_store_ready_o),
      .vpu_dma_store_valid_i(vpu_dma_store_valid_i),
      .vpu_dma_store_i      (vpu_dma_store_i),
      .vpu_dma_store_ready_o(vpu_dma_store_ready_o),
      .dma_cmd_store_done_o (dma_cmd_store_done_o),
      .axi_awvalid_o        (axi_awvalid_o),
      .axi_awready_i        (axi_awready_i),
      .axi_awaddr_o         (axi_awaddr_o),
      .axi_awlen_o          (axi_awlen_o),
      .axi_wvalid_o         (axi_wvalid_o),
      .axi_wready_i         (axi_wready_i),
      .axi_wdata_o          (axi_wdata_o),
      .axi_wstrb_o          (axi_wstrb_o),
      .axi_wlast_o          (axi_wlast_o),
      .axi_bvalid_i         (axi_bvalid_i),
      .axi_bready_o         (axi_bready_o),
      .axi_bresp_i          (axi_bresp_i),
      .error_o              (wr_error),
      .outstanding_o        (wr_outstanding),
      .pending_o            (wr_pending)
  );

  assign axi_awid_o = '0;
  assign axi_awsize_o = 3'(BeatW);
  assign axi_awburst_o = 2'b01;
  assign axi_awlock_o = 1'b0;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o = 3'b000;

  // writes use one ID, and the checker reads the bulk count
  assign unused_status = ^{axi_bid_i, bulk_count};

  // Reads in flight on the bus, from the cycle after the address handshake to the cycle of
  // the last beat. A drain or clear leaves the count alone, because the bus still holds them.
  assign read_start = axi_arvalid_o && axi_arready_i;
  assign read_end = axi_rvalid_i && axi_rready_o && axi_rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else if (read_start != read_end) begin
      reads_q <= read_start ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  assign dma_host_reads_o = 5'(reads_q);

  assign dma_cmd_idle_o = !rd_outstanding && !wr_outstanding && !rd_ctx_busy && !rd_out_busy
      && (drain_q || (!rd_pending && !wr_pending && !(|load_busy)));


endmodule
