module kb_dma_rd_arb
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       cmd_all_clear_i,
    input  logic                                       drain_i,
    input  logic                                       run_i,
    // descriptor fetch
    input  logic                                       cmd_dma_desc_valid_i,
    input  logic               [         AxiAddrW-1:0] cmd_dma_desc_addr_i,
    input  logic               [      CmdReadLenW-1:0] cmd_dma_desc_len_i,
    input  logic               [      CmdReadTagW-1:0] cmd_dma_desc_tag_i,
    output logic                                       dma_cmd_desc_ready_o,
    // gather line reads
    input  logic                                       gather_dma_line_valid_i,
    input  logic               [         AxiAddrW-1:0] gather_dma_line_addr_i,
    input  logic                                       gather_dma_line_beats_i,
    input  logic               [                  5:0] gather_dma_line_tag_i,
    output logic                                       gather_dma_line_ready_o,
    // load bursts
    input  logic               [      LoadClasses-1:0] load_valid_i,
    input  kb_dma_load_burst_t [      LoadClasses-1:0] load_i,
    output logic               [      LoadClasses-1:0] load_ready_o,
    // AXI read address
    output logic                                       axi_arvalid_o,
    input  logic                                       axi_arready_i,
    output logic               [              IdW-1:0] axi_arid_o,
    output logic               [         AxiAddrW-1:0] axi_araddr_o,
    output logic               [          AxiLenW-1:0] axi_arlen_o,
    // context of a new ID and IDs released by the read side
    output logic                                       alloc_valid_o,
    output logic               [              IdW-1:0] alloc_id_o,
    output kb_dma_ctx_t                                alloc_ctx_o,
    input  logic               [          ReadIds-1:0] release_i,
    output logic                                       outstanding_o,
    output logic                                       pending_o,
    output logic               [$clog2(ReadIds+1)-1:0] bulk_count_o
);

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic                beats;
    logic [5:0]          tag;
  } line_req_t;

  localparam int unsigned CountW = $clog2(ReadIds + 1);

  logic                                 desc_valid_q;
  logic               [   AxiAddrW-1:0] desc_addr_q;
  logic               [CmdReadLenW-1:0] desc_len_q;
  logic               [CmdReadTagW-1:0] desc_tag_q;
  logic                                 line_valid;
  line_req_t                            line_in;
  line_req_t                            line_req;
  logic                                 line_pop;
  logic                                 line_split;
  logic                                 line_second_q;
  logic                                 line_in_ready;

  logic               [    ReadIds-1:0] busy_q;
  logic               [    ReadIds-1:0] bulk_q;
  logic               [    ReadIds-1:0] release_all;
  logic               [     CountW-1:0] bulk_count;
  logic                                 id_free;
  logic               [        IdW-1:0] id_pick;
  logic                                 can_issue;
  logic                                 bulk_ok;
  logic                                 grant_line;
  logic                                 grant_desc;
  logic               [LoadClasses-1:0] grant_load;
  logic               [            1:0] rr_q;
  logic               [            1:0] load_pick;
  logic                                 load_any;
  kb_dma_load_burst_t                   load_sel;

  logic                                 ar_in_valid;
  logic                                 ar_in_ready;
  kb_dma_ar_t                           ar_in;
  logic                                 ar_out_valid;
  logic                                 ar_out_ready;
  kb_dma_ar_t                           ar_out;
  logic                                 ar_shown_q;
  logic                                 ar_drop;
  logic               [            1:0] ar_count;
  logic               [            1:0] unused_line_count;

  // Command-processor request register. Its reads are tagged by requester, and each read
  // gets an ID of its own like any other, so several may be in flight.
  assign dma_cmd_desc_ready_o = run_i && !drain_i && !desc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      desc_valid_q <= 1'b0;
    end else if (cmd_dma_desc_valid_i && dma_cmd_desc_ready_o) begin
      desc_valid_q <= 1'b1;
    end else if (grant_desc) begin
      desc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_dma_desc_valid_i && dma_cmd_desc_ready_o) begin
      desc_addr_q <= cmd_dma_desc_addr_i;
      desc_len_q  <= cmd_dma_desc_len_i;
      desc_tag_q  <= cmd_dma_desc_tag_i;
    end
  end

  // line requests
  assign line_in.addr  = gather_dma_line_addr_i;
  assign line_in.beats = gather_dma_line_beats_i;
  assign line_in.tag   = gather_dma_line_tag_i;

  kb_fifo #(
      .T    (line_req_t),
      .Depth(2)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (gather_dma_line_valid_i && run_i && !drain_i),
      .in_ready_o (line_in_ready),
      .in_data_i  (line_in),
      .out_valid_o(line_valid),
      .out_ready_i(line_pop),
      .out_data_o (line_req),
      .count_o    (unused_line_count)
  );

  assign gather_dma_line_ready_o = line_in_ready && run_i && !drain_i;

  // a two-beat line that crosses a page goes out as two one-beat bursts
  assign line_split = line_req.beats && (line_req.addr[PageW-1:BeatW] == '1);
  assign line_pop = grant_line && (!line_split || line_second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_second_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      line_second_q <= 1'b0;
    end else if (grant_line) begin
      line_second_q <= line_split && !line_second_q;
    end
  end

  // ID pool
  assign release_all = release_i | ((ar_drop) ? (ReadIds'(1) << ar_out.id) : '0);

  always_comb begin
    id_free = 1'b0;
    id_pick = '0;
    for (int i = ReadIds - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        id_free = 1'b1;
        id_pick = IdW'(i);
      end
    end
  end

  always_comb begin
    bulk_count = '0;
    for (int i = 0; i < ReadIds; i++) begin
      bulk_count = bulk_count + CountW'(bulk_q[i]);
    end
  end

  assign bulk_ok   = (bulk_count < CountW'(BulkIdsMax));
  assign can_issue = run_i && !drain_i && ar_in_ready && id_free;

  // line reads first, then the descriptor, then loads in turn
  always_comb begin
    load_any  = 1'b0;
    load_pick = '0;
    for (int k = LoadClasses - 1; k >= 0; k--) begin
      if (load_valid_i[(int'(rr_q)+k)%LoadClasses]) begin
        load_any  = 1'b1;
        load_pick = 2'((int'(rr_q) + k) % LoadClasses);
      end
    end
  end

  // The pick is below LoadClasses by construction, and the compare keeps the select in
  // range for synthesis as well.
  always_comb begin
    load_sel = '0;
    for (int c = 0; c < LoadClasses; c++) begin
      if (load_pick == 2'(c)) begin
        load_sel = load_i[c];
      end
    end
  end

  assign grant_line = can_issue && line_valid;
  assign grant_desc = can_issue && !line_valid && bulk_ok && desc_valid_q;

  always_comb begin
    grant_load = '0;
    if (can_issue && !line_valid && bulk_ok && !desc_valid_q && load_any) begin
      grant_load[load_pick] = 1'b1;
    end
  end

  assign load_ready_o = grant_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (cmd_all_clear_i) begin
      rr_q <= '0;
    end else if (|grant_load) begin
      rr_q <= (load_pick == 2'(LoadClasses - 1)) ? '0 : load_pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      bulk_q <= '0;
    end else if (cmd_all_clear_i) begin
      busy_q <= '0;
      bulk_q <= '0;
    end else begin
      for (int i = 0; i < ReadIds; i++) begin
        if (ar_in_valid && (id_pick == IdW'(i))) begin
          busy_q[i] <= 1'b1;
          bulk_q[i] <= !grant_line;
        end else if (release_all[i]) begin
          busy_q[i] <= 1'b0;
          bulk_q[i] <= 1'b0;
        end
      end
    end
  end

  // new context and address
  always_comb begin
    alloc_ctx_o = '0;
    ar_in = '0;
    ar_in.id = id_pick;
    if (grant_line) begin
      alloc_ctx_o.kind = KindLine;
      alloc_ctx_o.tag = line_req.tag;
      alloc_ctx_o.beat = line_second_q;
      ar_in.addr = line_second_q ? line_req.addr + AxiAddrW'(BeatBytes) : line_req.addr;
      ar_in.len = AxiLenW'(line_req.beats && !line_split);
    end else if (grant_desc) begin
      alloc_ctx_o.kind = KindDesc;
      alloc_ctx_o.tag = 6'(desc_tag_q);
      ar_in.addr = desc_addr_q;
      ar_in.len = AxiLenW'(desc_len_q);
    end else begin
      alloc_ctx_o.kind = KindLoad;
      alloc_ctx_o.load_class = load_pick;
      alloc_ctx_o.slot = load_sel.burst.tag;
      alloc_ctx_o.wide = load_sel.wide;
      alloc_ctx_o.parity = load_sel.parity;
      alloc_ctx_o.i0 = load_sel.burst.i0;
      alloc_ctx_o.i0_stop = load_sel.burst.i0_stop;
      alloc_ctx_o.i0_last = load_sel.burst.i0_last;
      alloc_ctx_o.i1 = load_sel.burst.i1;
      alloc_ctx_o.i2 = load_sel.burst.i2;
      alloc_ctx_o.i3 = load_sel.burst.i3;
      alloc_ctx_o.elem_size = load_sel.burst.elem_size;
      alloc_ctx_o.last_size = load_sel.burst.last_size;
      alloc_ctx_o.offset = load_sel.burst.offset;
      alloc_ctx_o.tail = load_sel.burst.tail;
      alloc_ctx_o.tail_slot = {load_pick, load_sel.burst.tail_slot};
      alloc_ctx_o.head_slot = {load_pick, load_sel.burst.head_slot};
      ar_in.addr = load_sel.burst.addr;
      ar_in.len = load_sel.burst.len;
    end
  end

  assign ar_in_valid = grant_line || grant_desc || (|grant_load);
  assign alloc_valid_o = ar_in_valid;
  assign alloc_id_o = id_pick;

  // address queue, entries not yet on the bus are dropped in a drain
  kb_fifo #(
      .T    (kb_dma_ar_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_out_valid),
      .out_ready_i(ar_out_ready),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  assign axi_arvalid_o = ar_out_valid && run_i && (!drain_i || ar_shown_q);
  assign ar_drop = ar_out_valid && drain_i && !ar_shown_q;
  assign ar_out_ready = (axi_arvalid_o && axi_arready_i) || ar_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_shown_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      ar_shown_q <= 1'b0;
    end else begin
      ar_shown_q <= axi_arvalid_o && !axi_arready_i;
    end
  end

  assign axi_arid_o = ar_out.id;
  assign axi_araddr_o = {ar_out.addr[AxiAddrW-1:4], 4'b0000};
  assign axi_arlen_o = ar_out.len;

  assign outstanding_o = (|busy_q) || (ar_count != '0);
  assign pending_o = desc_valid_q || line_valid || line_second_q;
  assign bulk_count_o = bulk_count;

endmodule
