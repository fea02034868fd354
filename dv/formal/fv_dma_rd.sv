module fv_dma_rd
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 cmd_all_clear_i,
    input logic                                 drain_i,
    input logic                                 run_i,
    input logic                                 cmd_dma_desc_valid_i,
    input logic               [   AxiAddrW-1:0] cmd_dma_desc_addr_i,
    input logic                                 gather_dma_line_valid_i,
    input logic               [   AxiAddrW-1:0] gather_dma_line_addr_i,
    input logic                                 gather_dma_line_beats_i,
    input logic               [            5:0] gather_dma_line_tag_i,
    input logic               [LoadClasses-1:0] load_valid_i,
    input kb_dma_load_burst_t [LoadClasses-1:0] load_i,
    input logic                                 axi_arready_i,
    input logic                                 axi_rvalid_i,
    input logic               [        IdW-1:0] axi_rid_i,
    input logic               [   AxiDataW-1:0] axi_rdata_i,
    input logic               [            1:0] axi_rresp_i,
    input logic                                 axi_rlast_i
);

  localparam int unsigned CountW = $clog2(ReadIds + 1);
  localparam int unsigned BeatsW = AxiLenW + 1;

  typedef struct packed {
    kb_dma_kind_e         kind;
    logic [1:0]           load_class;
    logic [LoadSlotW-1:0] slot;
    logic [5:0]           tag;
    logic                 beat;
  } owner_t;

  logic                                            dma_cmd_desc_ready;
  logic                                            gather_dma_line_ready;
  logic          [LoadClasses-1:0]                 load_ready;
  logic                                            axi_arvalid;
  logic          [        IdW-1:0]                 axi_arid;
  logic          [   AxiAddrW-1:0]                 axi_araddr;
  logic          [    AxiLenW-1:0]                 axi_arlen;
  logic                                            alloc_valid;
  logic          [        IdW-1:0]                 alloc_id;
  kb_dma_ctx_t                                     alloc_ctx;
  logic          [    ReadIds-1:0]                 release_ids;
  logic                                            outstanding;
  logic                                            pending;
  logic          [     CountW-1:0]                 bulk_count;
  logic                                            axi_rready;
  logic          [LoadClasses-1:0][SplitSlots-1:0] split_free;
  logic                                            op_valid;
  kb_dma_rd_op_t                                   op;
  logic                                            error;
  logic                                            busy;

  logic                                            init_q = 1'b1;
  logic          [    ReadIds-1:0]                 on_bus_q;
  logic          [     BeatsW-1:0]                 beats_left_q          [ReadIds];
  logic          [    ReadIds-1:0]                 owned_q;
  owner_t                                          owner_q               [ReadIds];
  logic          [   AxiAddrW-1:4]                 owner_addr_q          [ReadIds];
  logic                                            r_waiting_q;
  logic          [        IdW-1:0]                 r_id_q;
  logic                                            r_last_q;
  logic                                            ar_fire;
  logic                                            r_fire;
  logic          [     CountW-1:0]                 on_bus_count;
  owner_t                                          alloc_owner;
  owner_t                                          head_owner;
  logic          [   AxiAddrW-1:0]                 alloc_addr;

  kb_dma_rd_arb u_arb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .drain_i                (drain_i),
      .run_i                  (run_i),
      .cmd_dma_desc_valid_i   (cmd_dma_desc_valid_i),
      .cmd_dma_desc_addr_i    (cmd_dma_desc_addr_i),
      .dma_cmd_desc_ready_o   (dma_cmd_desc_ready),
      .gather_dma_line_valid_i(gather_dma_line_valid_i),
      .gather_dma_line_addr_i (gather_dma_line_addr_i),
      .gather_dma_line_beats_i(gather_dma_line_beats_i),
      .gather_dma_line_tag_i  (gather_dma_line_tag_i),
      .gather_dma_line_ready_o(gather_dma_line_ready),
      .load_valid_i           (load_valid_i),
      .load_i                 (load_i),
      .load_ready_o           (load_ready),
      .axi_arvalid_o          (axi_arvalid),
      .axi_arready_i          (axi_arready_i),
      .axi_arid_o             (axi_arid),
      .axi_araddr_o           (axi_araddr),
      .axi_arlen_o            (axi_arlen),
      .alloc_valid_o          (alloc_valid),
      .alloc_id_o             (alloc_id),
      .alloc_ctx_o            (alloc_ctx),
      .release_i              (release_ids),
      .outstanding_o          (outstanding),
      .pending_o              (pending),
      .bulk_count_o           (bulk_count)
  );

  kb_dma_rd_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_all_clear_i(cmd_all_clear_i),
      .drain_i        (drain_i),
      .run_i          (run_i),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready),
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
      .error_o        (error),
      .busy_o         (busy)
  );

  assign ar_fire = axi_arvalid && axi_arready_i;
  assign r_fire  = axi_rvalid_i && axi_rready;

  always_comb begin
    on_bus_count = '0;
    for (int i = 0; i < ReadIds; i++) begin
      on_bus_count = on_bus_count + CountW'(on_bus_q[i]);
    end
  end

  // who asked for each ID, until the last beat or a drain before the bus frees it: the kind and tags of the context and the address of the burst
  assign alloc_owner = '{
          kind: alloc_ctx.kind,
          load_class: alloc_ctx.load_class,
          slot: alloc_ctx.slot,
          tag: alloc_ctx.tag,
          beat: alloc_ctx.beat
      };
  assign alloc_addr = u_arb.ar_in.addr;

  always_comb begin
    head_owner = '0;
    for (int i = 0; i < ReadIds; i++) begin
      if (u_ctx.head_q.id == IdW'(i)) begin
        head_owner = owner_q[i];
      end
    end
  end

  // reset in the first cycle
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The memory answers only IDs on the bus, ends each burst with its last beat after
  // exactly len + 1 beats, and holds a beat until it is taken. A clear comes only when
  // the read side is idle, as the command processor drains first.
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (!axi_rvalid_i || on_bus_q[axi_rid_i]);
      assume (!axi_rvalid_i || (axi_rlast_i == (beats_left_q[axi_rid_i] == BeatsW'(1))));
      assume (!r_waiting_q || (axi_rvalid_i && (axi_rid_i == r_id_q) && (axi_rlast_i == r_last_q)));
      assume (!cmd_all_clear_i || (!outstanding && !busy && (on_bus_q == '0)));
    end
  end

  // reads on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_bus_q <= '0;
      owned_q <= '0;
      r_waiting_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      on_bus_q <= '0;
      owned_q <= '0;
      r_waiting_q <= 1'b0;
    end else begin
      for (int i = 0; i < ReadIds; i++) begin
        if (ar_fire && (axi_arid == IdW'(i))) begin
          on_bus_q[i] <= 1'b1;
          beats_left_q[i] <= BeatsW'(axi_arlen) + 1'b1;
        end else if (r_fire && (axi_rid_i == IdW'(i))) begin
          beats_left_q[i] <= beats_left_q[i] - 1'b1;
          if (axi_rlast_i) begin
            on_bus_q[i] <= 1'b0;
          end
        end
        if (alloc_valid && (alloc_id == IdW'(i))) begin
          owned_q[i] <= 1'b1;
          owner_q[i] <= alloc_owner;
          owner_addr_q[i] <= alloc_addr[AxiAddrW-1:4];
        end else if (u_arb.release_all[i]) begin
          owned_q[i] <= 1'b0;
        end
      end
      r_waiting_q <= axi_rvalid_i && !axi_rready;
      r_id_q <= axi_rid_i;
      r_last_q <= axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // no ID is reused before its last beat, and at most ReadIds reads are in flight
      a_id_free : assert (!axi_arvalid || !on_bus_q[axi_arid]);
      a_in_flight : assert (on_bus_count <= CountW'(ReadIds));
      a_bulk_ids : assert (bulk_count <= CountW'(BulkIdsMax));
      a_alloc_free : assert (!alloc_valid || !owned_q[alloc_id]);

      // the burst on the bus and every beat of it belong to the request that took the ID
      a_ar_owner :
      assert (!axi_arvalid || (owned_q[axi_arid] && (owner_addr_q[axi_arid] == axi_araddr[AxiAddrW-1:4])));
      a_beat_owner :
      assert (!u_ctx.work || (owned_q[u_ctx.head_q.id] && (u_ctx.ctx.kind == head_owner.kind)
          && (u_ctx.ctx.load_class == head_owner.load_class) && (u_ctx.ctx.slot == head_owner.slot)
          && (u_ctx.ctx.tag == head_owner.tag)));
      a_head_select :
      assert (!u_ctx.head_valid_q || (u_ctx.head_select_q == (ReadIds'(1) << u_ctx.head_q.id)));
      a_release_owned : assert ((u_arb.release_all & ~owned_q) == '0);
    end
  end

endmodule
