module kb_dma_rd_ctx
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            cmd_all_clear_i,
    input  logic                                            drain_i,
    input  logic                                            run_i,
    // AXI read data
    input  logic                                            axi_rvalid_i,
    output logic                                            axi_rready_o,
    input  logic          [        IdW-1:0]                 axi_rid_i,
    input  logic          [   AxiDataW-1:0]                 axi_rdata_i,
    input  logic          [            1:0]                 axi_rresp_i,
    input  logic                                            axi_rlast_i,
    // contexts
    input  logic                                            alloc_valid_i,
    input  logic          [        IdW-1:0]                 alloc_id_i,
    input  kb_dma_ctx_t                                     alloc_ctx_i,
    output logic          [    ReadIds-1:0]                 release_o,
    output logic          [LoadClasses-1:0][SplitSlots-1:0] split_free_o,
    // to the write stages
    output logic                                            op_valid_o,
    output kb_dma_rd_op_t                                   op_o,
    output logic                                            error_o,
    output logic                                            busy_o
);

  localparam int unsigned SpanW = BeatW + 3;
  localparam logic signed [SpanW-1:0] BeatEnd = SpanW'(BeatBytes);

  logic                              beat_in_ready;
  logic                              beat_push;
  kb_dma_beat_t                      beat_in;
  logic                              head_valid;
  kb_dma_beat_t                      head;
  logic                              head_pop;
  logic                              unused_resp_low;

  logic                              head_valid_q;
  kb_dma_beat_t                      head_q;
  logic          [      ReadIds-1:0] head_select_q;
  logic                              spare_valid_q;
  kb_dma_beat_t                      spare_q;
  logic          [      ReadIds-1:0] spare_select_q;
  logic          [      ReadIds-1:0] beat_in_select;
  logic                              head_load;
  logic                              head_from_spare;
  logic                              spare_load;
  logic                              clear;

  kb_dma_ctx_t                       ctx_q           [      ReadIds];
  logic          [     AxiDataW-1:0] prev_q          [      ReadIds];
  logic          [SplitSlotsAll-1:0] split_valid_q;
  logic          [     AxiDataW-1:0] split_data_q    [SplitSlotsAll];

  kb_dma_ctx_t                       ctx;
  kb_dma_ctx_t                       ctx_next;
  logic          [     AxiDataW-1:0] prev;
  logic                              work;
  logic                              is_load;
  logic          [        SizeW-1:0] size;
  logic          [         IdxW-1:0] i0_inc;
  logic          [         IdxW-1:0] i0_skip;
  kb_dma_ctx_t                       alloc_ctx;
  logic                              alloc_valid_q;
  logic          [          IdW-1:0] alloc_id_q;
  kb_dma_ctx_t                       alloc_ctx_q;
  logic signed   [        SpanW-1:0] end_pos;
  logic signed   [        SpanW-1:0] end_next;
  logic                              fits;
  logic                              at_stop;
  logic                              lone_low;
  logic                              low_from_split;
  logic          [    SplitIdxW-1:0] split_idx;
  logic                              split_at_tail;
  logic                              split_has_tail;
  logic                              split_has_head;
  logic                              split_has;
  logic          [     AxiDataW-1:0] split_data;
  logic                              consume;
  logic                              split_store;
  logic                              split_take;
  kb_dma_rd_op_t                     op_next;
  logic                              op_valid_q;
  kb_dma_rd_op_t                     op_q;

  // two-entry beat queue, so rready comes from a flop
  assign beat_in.id = axi_rid_i;
  assign beat_in.data = axi_rdata_i;
  assign beat_in.last = axi_rlast_i;
  assign beat_in.error = axi_rresp_i[1];

  always_comb begin
    beat_in_select = '0;
    beat_in_select[axi_rid_i] = 1'b1;
  end

  // The head entry always sits in the same flops, and its ID is also kept one-hot, because the
  // head ID selects the context table at the start of this unit's longest path.
  assign clear = cmd_all_clear_i;
  assign beat_in_ready = !spare_valid_q && run_i;
  assign beat_push = axi_rvalid_i && beat_in_ready;
  assign head_from_spare = head_pop && spare_valid_q;
  assign head_load = head_from_spare || (beat_push && (!head_valid_q || head_pop));
  assign spare_load = beat_push && head_valid_q && !(head_pop && !spare_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (clear) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      head_valid_q  <= head_load || (head_valid_q && !head_pop);
      spare_valid_q <= spare_load || (spare_valid_q && !head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q        <= head_from_spare ? spare_q : beat_in;
      head_select_q <= head_from_spare ? spare_select_q : beat_in_select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spare_load) begin
      spare_q        <= beat_in;
      spare_select_q <= beat_in_select;
    end
  end

  assign head_valid = head_valid_q;
  assign head = head_q;

  assign axi_rready_o = beat_in_ready;
  assign error_o = beat_push && beat_in.error;
  assign unused_resp_low = ^{axi_rresp_i[0], head.error};

  // context of the beat at the head
  always_comb begin
    ctx  = '0;
    prev = '0;
    for (int i = 0; i < ReadIds; i++) begin
      ctx  = ctx | (ctx_q[i] & {$bits(kb_dma_ctx_t) {head_select_q[i]}});
      prev = prev | (prev_q[i] & {AxiDataW{head_select_q[i]}});
    end
  end
  assign work = head_valid && !drain_i;
  assign is_load = (ctx.kind == KindLoad);

  // sizes and the stop flag are kept a step ahead, so that no index compare sits in this path
  assign size = ctx.size;
  assign i0_inc = ctx.i0 + 1'b1;
  assign i0_skip = ctx.i0 + IdxW'(2);
  assign end_pos = SpanW'(ctx.offset) + $signed({2'b00, ctx.size});
  assign end_next = end_pos + $signed({2'b00, ctx.size_next});
  assign fits = (end_pos <= BeatEnd);
  assign at_stop = ctx.stop;
  assign lone_low = at_stop && !(ctx.parity ^ ctx.i0[0]);
  assign low_from_split = ctx.tail && (ctx.offset < 0);
  assign split_at_tail = ctx.tail && fits;
  assign split_idx = split_at_tail ? ctx.tail_slot : ctx.head_slot;

  // six slots, selected by compare so that no index passes the end
  always_comb begin
    split_has_tail = 1'b0;
    split_has_head = 1'b0;
    split_data = '0;
    for (int s = 0; s < SplitSlotsAll; s++) begin
      if (ctx.tail_slot == SplitIdxW'(s)) begin
        split_has_tail = split_valid_q[s];
      end
      if (ctx.head_slot == SplitIdxW'(s)) begin
        split_has_head = split_valid_q[s];
      end
      if (split_idx == SplitIdxW'(s)) begin
        split_data = split_data_q[s];
      end
    end
  end

  assign split_has = split_at_tail ? split_has_tail : split_has_head;

  // one element per cycle, the beat leaves with the last element that ends in it
  always_comb begin
    ctx_next = ctx;
    op_next = '0;
    op_next.kind = ctx.kind;
    op_next.load_class = ctx.load_class;
    op_next.slot = ctx.slot;
    op_next.wide = ctx.wide;
    op_next.size = size;
    op_next.shift = ctx.offset[BeatW-1:0];
    op_next.window = {head.data, head.data};
    op_next.i0 = MapIdxW'(ctx.i0);
    op_next.i1 = ctx.i1;
    op_next.i2 = ctx.i2;
    op_next.i3 = ctx.i3;
    op_next.tag = ctx.tag;
    op_next.beat = ctx.beat;
    op_next.last = head.last;
    consume = 1'b0;
    split_store = 1'b0;
    split_take = 1'b0;

    if (!is_load || ctx.done) begin
      // the second beat of a two-beat line
      ctx_next.beat = 1'b1;
      consume = 1'b1;
    end else if (fits) begin
      if (low_from_split && !split_has) begin
        split_store = 1'b1;
      end else begin
        split_take = low_from_split;
        // The low half of a weight word waits in the previous-beat register, so both halves
        // must be consecutive beats of one burst, as whole 32-byte aligned words are.
        // A run that ends on a low half, as a depthwise load of an odd number of groups
        // does, writes that half alone with the high half zero.
        if (ctx.wide) begin
          op_next.write  = ctx.parity ^ ctx.i0[0] || lone_low;
          op_next.window = lone_low ? {{AxiDataW{1'b0}}, head.data} : {head.data, prev};
          op_next.shift  = '0;
        end else begin
          op_next.write = 1'b1;
          if (ctx.offset < 0) begin
            op_next.window = {head.data, low_from_split ? split_data : prev};
          end
        end
      end
      ctx_next.tail = 1'b0;
      if (at_stop) begin
        ctx_next.done = 1'b1;
        consume = 1'b1;
      end else begin
        ctx_next.i0 = i0_inc;
        ctx_next.size = ctx.size_next;
        ctx_next.size_next = (i0_skip == ctx.i0_last) ? ctx.last_size : ctx.elem_size;
        ctx_next.stop = (i0_inc == ctx.i0_stop);
        if (end_pos == BeatEnd) begin
          ctx_next.offset = '0;
          consume = 1'b1;
        end else if ((end_next > BeatEnd) && !head.last) begin
          ctx_next.offset = (BeatW + 1)'(end_pos - BeatEnd);
          consume = 1'b1;
        end else begin
          ctx_next.offset = (BeatW + 1)'(end_pos);
        end
      end
    end else if (head.last) begin
      // first half of an element split at a page boundary
      if (split_has) begin
        split_take = 1'b1;
        op_next.write = 1'b1;
        op_next.window = {split_data, head.data};
      end else begin
        split_store = 1'b1;
      end
      ctx_next.done = 1'b1;
      consume = 1'b1;
    end else begin
      ctx_next.offset = (BeatW + 1)'(SpanW'(ctx.offset) - BeatEnd);
      consume = 1'b1;
    end

    op_next.complete = is_load && consume && head.last;
  end

  assign head_pop = head_valid && (drain_i || consume);

  // first element of a new burst
  always_comb begin
    alloc_ctx = alloc_ctx_i;
    alloc_ctx.size = (alloc_ctx_i.i0 == alloc_ctx_i.i0_last) ? alloc_ctx_i.last_size :
        alloc_ctx_i.elem_size;
    alloc_ctx.size_next = (alloc_ctx_i.i0 + 1'b1 == alloc_ctx_i.i0_last) ?
        alloc_ctx_i.last_size : alloc_ctx_i.elem_size;
    alloc_ctx.stop = (alloc_ctx_i.i0 == alloc_ctx_i.i0_stop);
  end

  // The table takes a new context one cycle after the grant, which keeps the grant logic off
  // its write enables. The address waits at least that cycle in the address queue, so no beat
  // of the burst can reach the head before the context is in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= alloc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      alloc_id_q  <= alloc_id_i;
      alloc_ctx_q <= alloc_ctx;
    end
  end

  // context table
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ReadIds; i++) begin
      if (alloc_valid_q && (alloc_id_q == IdW'(i))) begin
        ctx_q[i] <= alloc_ctx_q;
      end else if (work && head_select_q[i]) begin
        ctx_q[i] <= ctx_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ReadIds; i++) begin
      if (work && consume && head_select_q[i]) begin
        prev_q[i] <= head.data;
      end
    end
  end

  always_comb begin
    release_o = '0;
    if (head_valid && head_pop && head.last) begin
      release_o[head.id] = 1'b1;
    end
  end

  // split element halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= '0;
    end else if (cmd_all_clear_i || drain_i) begin
      split_valid_q <= '0;
    end else if (work && is_load) begin
      if (split_store) begin
        split_valid_q[split_idx] <= 1'b1;
      end else if (split_take) begin
        split_valid_q[split_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (work && is_load && split_store) begin
      split_data_q[split_idx] <= head.data;
    end
  end

  always_comb begin
    split_free_o = '0;
    if (work && is_load && split_take) begin
      split_free_o[split_idx[SplitIdxW-1:SplitSlotW]][split_idx[SplitSlotW-1:0]] = 1'b1;
    end
  end

  // step register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (cmd_all_clear_i || drain_i) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= work;
    end
  end

  always_ff @(posedge clk_i) begin
    if (work) begin
      op_q <= op_next;
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;
  assign busy_o = head_valid_q || op_valid_q;

endmodule
