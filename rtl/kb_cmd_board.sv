module kb_cmd_board
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           sched_board_clear_i,
    input  logic                           sched_board_pof_valid_i,
    input  kb_cmd_load_t [LoadClasses-1:0] sched_board_load_i,
    // only the fields that name buffers and tokens are read here
    // verilator lint_off UNUSEDSIGNAL
    input  kb_compute_t                    sched_board_compute_i,
    input  kb_post_t                       sched_board_post_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           sched_board_store_last_i,
    input  logic         [LoadClasses-1:0] sched_board_load_fire_i,
    input  logic                           sched_board_compute_fire_i,
    input  logic                           sched_board_post_fire_i,
    input  logic                           sched_board_store_fire_i,
    input  logic                           sched_board_o_post_in_i,
    input  kb_events_t                     unit_cmd_events_i,
    output logic         [LoadClasses-1:0] board_sched_load_ok_o,
    output logic                           board_sched_compute_ok_o,
    output logic                           board_sched_post_ok_o,
    output logic                           board_sched_store_ok_o,
    output logic                           board_sched_o_post_queued_o,
    output logic                           board_sched_empty_o,
    output logic                           board_sched_desc_complete_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned ExpectDepth = 2;
  localparam int unsigned StoreExpectDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ExpectCountW = $clog2(ExpectDepth + 1);
  localparam int unsigned StoreCountW = $clog2(StoreExpectDepth + 1);

  typedef kb_buf_state_e [1:0] buf_pair_t;

  // ofs names both offset halves (a deformable tile), rec one half (an attention tile)
  typedef struct packed {
    logic ofs;
    logic rec;
    logic last;
    logic buffer;
  } load_expect_t;

  // instructions at the queue heads and their dispatches
  kb_cmd_load_t [ LoadClasses-1:0]                   load_head;
  logic         [ LoadClasses-1:0]                   load_fire;
  logic                                              compute_fire;
  logic                                              post_fire;
  // verilator lint_off UNUSEDSIGNAL
  kb_compute_t                                       compute_head;
  kb_post_t                                          post_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                                              store_fire;
  logic                                              o_post_in;

  // scoreboard
  buf_pair_t                                         a_state_q;
  buf_pair_t                                         w_state_q;
  buf_pair_t                                         p_state_q;
  buf_pair_t                                         c_state_q;
  buf_pair_t                                         a_state_d;
  buf_pair_t                                         w_state_d;
  buf_pair_t                                         p_state_d;
  buf_pair_t                                         c_state_d;
  buf_pair_t                                         o_state_q;
  buf_pair_t                                         o_state_d;
  logic                                              load_ofs;
  logic                                              load_rec;
  logic                                              load_o_any;
  logic                                              compute_attn;
  logic                                              compute_sampled;
  logic                                              compute_entry;
  logic                                              compute_a_ok;
  logic                                              compute_w_ok;
  logic                                              compute_o_ok;
  logic                                              o_post_out;
  logic         [ QueueCountW-1:0]                   o_post_count_q;
  logic                                              compute_c_ok;
  logic                                              post_c_ok;
  logic                                              post_p_ok;
  logic                                              post_o_write;
  logic                                              post_o_ok;
  logic         [ LoadClasses-1:0]                   load_ok;
  logic                                              compute_ok;
  logic                                              post_ok;
  logic                                              store_ok;

  // expected completion events
  logic         [ LoadClasses-1:0]                   load_expect_ready;
  logic         [ LoadClasses-1:0]                   load_expect_valid;
  load_expect_t [ LoadClasses-1:0]                   load_expect;
  load_expect_t [ LoadClasses-1:0]                   load_expect_in;
  logic                                              a_expect_ready;
  logic                                              a_expect_valid;
  logic                                              a_expect_buffer;
  logic                                              w_expect_ready;
  logic                                              w_expect_valid;
  logic                                              w_expect_buffer;
  logic                                              c_ready_expect_ready;
  logic                                              c_ready_expect_valid;
  kb_expect_t                                        c_ready_expect;
  logic                                              c_ready_half_q;
  logic                                              c_ready_buffer;
  logic                                              c_ready_pop;
  logic                                              c_free_expect_ready;
  logic                                              c_free_expect_valid;
  logic                                              c_free_pop;
  logic                                              c_free_half_q;
  logic                                              p_pop;
  logic                                              p_free_half_q;
  kb_expect_t                                        c_free_expect;
  logic                                              p_expect_ready;
  logic                                              p_expect_valid;
  kb_expect_t                                        p_expect;
  logic                                              o_ready_expect_ready;
  logic                                              o_ready_expect_valid;
  logic                                              o_ready_expect_data;
  logic                                              o_free_expect_ready;
  logic                                              o_free_expect_valid;
  kb_expect_t                                        o_free_expect;
  logic                                              store_expect_ready;
  logic                                              store_expect_valid;
  logic                                              store_expect_last;
  logic         [ LoadClasses-1:0][ExpectCountW-1:0] load_expect_count;
  logic         [ExpectCountW-1:0]                   a_expect_count;
  logic         [ExpectCountW-1:0]                   w_expect_count;
  logic         [ExpectCountW-1:0]                   c_ready_expect_count;
  logic         [ExpectCountW-1:0]                   c_free_expect_count;
  logic         [ExpectCountW-1:0]                   p_expect_count;
  logic         [ExpectCountW-1:0]                   o_ready_expect_count;
  logic         [ExpectCountW-1:0]                   o_free_expect_count;
  logic         [ StoreCountW-1:0]                   store_expect_count;
  logic         [ LoadClasses-1:0]                   load_event;
  logic                                              a_event;
  logic                                              w_event;
  logic                                              c_ready_event;
  logic                                              c_free_event;
  logic                                              p_event;
  logic                                              o_ready_event;
  logic                                              o_free_event;
  logic                                              store_event;

  assign load_head = sched_board_load_i;
  assign compute_head = sched_board_compute_i;
  assign post_head = sched_board_post_i;
  assign load_fire = sched_board_load_fire_i;
  assign compute_fire = sched_board_compute_fire_i;
  assign post_fire = sched_board_post_fire_i;
  assign store_fire = sched_board_store_fire_i;
  assign o_post_in = sched_board_o_post_in_i;

  // dispatch rules: a first writer needs FREE, a later writer FILLING, a reader READY
  assign load_ofs = (load_head[LoadPof].load.map.dst == DstOfs);
  assign load_rec = (load_head[LoadPof].load.map.dst == DstRec);
  assign load_o_any = load_ofs || load_rec;

  function automatic logic writer_ok(input kb_buf_state_e state, input logic first);
    return state == (first ? BufFree : BufFilling);
  endfunction

  always_comb begin
    for (int k = 0; k < LoadClasses; k++) begin
      unique case (kb_load_class_e'(k))
        LoadAct:
        load_ok[k] = writer_ok(a_state_q[load_head[k].load.map.buffer], load_head[k].first);
        LoadWgt:
        load_ok[k] = writer_ok(w_state_q[load_head[k].load.map.buffer], load_head[k].first);
        default: begin
          if (load_ofs) begin
            load_ok[k] = writer_ok(o_state_q[0], load_head[k].first) &&
                writer_ok(o_state_q[1], load_head[k].first);
          end else if (load_rec) begin
            load_ok[k] = writer_ok(o_state_q[load_head[k].load.map.buffer], load_head[k].first);
          end else begin
            load_ok[k] = writer_ok(p_state_q[load_head[k].load.map.buffer], load_head[k].first);
          end
        end
      endcase
      load_ok[k] = load_ok[k] && load_expect_ready[k];
    end
  end

  // a deformable pair writes both accumulator buffers
  always_comb begin
    if (compute_head.pair) begin
      compute_c_ok = compute_head.c_first ? (c_state_q == {BufFree, BufFree})
          : (c_state_q == {BufFilling, BufFilling});
    end else begin
      compute_c_ok = (c_state_q[compute_head.c_buffer]
          == (compute_head.c_first ? BufFree : BufFilling));
    end
  end

  // An attention or ROI COMPUTE reads no weight bank, an attention one also one offset half,
  // and with an empty window neither reads an activation buffer. A level, ROI or codebook
  // entry only carries its table, so it takes no token and expects no event.
  assign compute_attn = (compute_head.op == OpAttn);
  assign compute_sampled = compute_attn || (compute_head.op == OpRoi);
  assign compute_entry   = compute_head.level_entry || compute_head.roi_entry
      || compute_head.codebook_entry;
  assign compute_a_ok = compute_head.a_unused || (a_state_q[compute_head.a_buffer] == BufReady);
  assign compute_w_ok = compute_sampled || (w_state_q[compute_head.w_buffer] == BufReady);

  always_comb begin
    if (compute_head.deform_phase) begin
      compute_o_ok = (o_state_q == {BufReady, BufReady});
    end else if (compute_attn) begin
      compute_o_ok = (o_state_q[compute_head.o_half] == BufReady);
    end else begin
      compute_o_ok = 1'b1;
    end
  end

  assign compute_ok = compute_entry || (compute_a_ok && compute_w_ok && compute_c_ok
      && compute_o_ok && (w_expect_ready || compute_sampled)
      && (a_expect_ready || !compute_head.a_last)
      && (c_ready_expect_ready || !compute_head.c_last)
      && (o_free_expect_ready || !compute_head.o_last));

  // an offset-mode POST of a deformable tile writes O, and c_both reads both C and both P
  assign post_c_ok = post_head.c_both ? (c_state_q == {BufReady, BufReady})
      : (c_state_q[post_head.c_buffer] == BufReady);
  assign post_p_ok = post_head.c_both ? (p_state_q == {BufReady, BufReady})
      : (p_state_q[post_head.p_buffer] == BufReady);
  assign post_o_write = post_head.offsets_mode && !post_head.offsets_store;

  // An offset load and a first offset-mode POST never wait at their heads together, because
  // an instruction between them waits through the C or P buffers for the older one. The POST
  // yields to the load all the same, so that O has one first writer by construction. It also
  // yields to a record load, which the walker issues only while no first offset-mode POST is
  // queued, so that load is always the older of the two.
  assign post_o_ok = !post_o_write || (writer_ok(
      o_state_q[0], post_head.o_first
  ) && writer_ok(
      o_state_q[1], post_head.o_first
  ) && (o_ready_expect_ready || !post_head.o_last) &&
      !(post_head.o_first && sched_board_pof_valid_i && load_o_any));

  // first offset-mode POSTs waiting in the POST queue
  assign o_post_out = post_fire && post_o_write && post_head.o_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_post_count_q <= '0;
    end else if (sched_board_clear_i) begin
      o_post_count_q <= '0;
    end else if (o_post_in != o_post_out) begin
      o_post_count_q <= o_post_in ? o_post_count_q + 1'b1 : o_post_count_q - 1'b1;
    end
  end

  assign board_sched_o_post_queued_o = (o_post_count_q != '0);

  assign post_ok = post_c_ok && post_p_ok && post_o_ok && c_free_expect_ready && p_expect_ready;

  assign store_ok = store_expect_ready;

  // completion events, matched in order against what was dispatched
  assign load_event = unit_cmd_events_i.load_done;
  assign a_event = unit_cmd_events_i.a_free;
  assign w_event = unit_cmd_events_i.w_free;
  assign c_ready_event = unit_cmd_events_i.c_ready;
  assign c_free_event = unit_cmd_events_i.c_free;
  assign p_event = unit_cmd_events_i.p_free;
  assign o_ready_event = unit_cmd_events_i.o_ready;
  assign o_free_event = unit_cmd_events_i.o_free;
  assign store_event = unit_cmd_events_i.store_done;

  for (genvar k = 0; k < LoadClasses; k++) begin : g_load_expect
    assign load_expect_in[k].ofs = (k == LoadPof) && load_ofs;
    assign load_expect_in[k].rec = (k == LoadPof) && load_rec;
    assign load_expect_in[k].last = load_head[k].last;
    assign load_expect_in[k].buffer = load_head[k].load.map.buffer;

    kb_fifo #(
        .T    (load_expect_t),
        .Depth(ExpectDepth)
    ) u_expect (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (sched_board_clear_i),
        .in_valid_i (load_fire[k]),
        .in_ready_o (load_expect_ready[k]),
        .in_data_i  (load_expect_in[k]),
        .out_valid_o(load_expect_valid[k]),
        .out_ready_i(load_event[k]),
        .out_data_o (load_expect[k]),
        .count_o    (load_expect_count[k])
    );
  end

  kb_fifo #(
      .T    (logic),
      .Depth(ExpectDepth)
  ) u_a_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (compute_fire && !compute_entry && compute_head.a_last),
      .in_ready_o (a_expect_ready),
      .in_data_i  (compute_head.a_buffer),
      .out_valid_o(a_expect_valid),
      .out_ready_i(a_event),
      .out_data_o (a_expect_buffer),
      .count_o    (a_expect_count)
  );

  kb_fifo #(
      .T    (logic),
      .Depth(ExpectDepth)
  ) u_w_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (compute_fire && !compute_entry && !compute_sampled),
      .in_ready_o (w_expect_ready),
      .in_data_i  (compute_head.w_buffer),
      .out_valid_o(w_expect_valid),
      .out_ready_i(w_event),
      .out_data_o (w_expect_buffer),
      .count_o    (w_expect_count)
  );

  // A pair's last writer is completed by two c_ready events, its own buffer first.
  kb_fifo #(
      .T    (kb_expect_t),
      .Depth(ExpectDepth)
  ) u_c_ready_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (compute_fire && !compute_entry && compute_head.c_last),
      .in_ready_o (c_ready_expect_ready),
      .in_data_i  ({compute_head.pair, compute_head.c_buffer}),
      .out_valid_o(c_ready_expect_valid),
      .out_ready_i(c_ready_pop),
      .out_data_o (c_ready_expect),
      .count_o    (c_ready_expect_count)
  );

  assign c_ready_pop = c_ready_event && (!c_ready_expect.both || c_ready_half_q);
  assign c_ready_buffer = c_ready_expect.buffer ^ c_ready_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ready_half_q <= 1'b0;
    end else if (sched_board_clear_i) begin
      c_ready_half_q <= 1'b0;
    end else if (c_ready_event && c_ready_expect_valid && c_ready_expect.both) begin
      c_ready_half_q <= !c_ready_half_q;
    end
  end

  kb_fifo #(
      .T    (kb_expect_t),
      .Depth(ExpectDepth)
  ) u_c_free_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (post_fire),
      .in_ready_o (c_free_expect_ready),
      .in_data_i  ({post_head.c_both, post_head.c_buffer}),
      .out_valid_o(c_free_expect_valid),
      .out_ready_i(c_free_pop),
      .out_data_o (c_free_expect),
      .count_o    (c_free_expect_count)
  );

  kb_fifo #(
      .T    (kb_expect_t),
      .Depth(ExpectDepth)
  ) u_p_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (post_fire),
      .in_ready_o (p_expect_ready),
      .in_data_i  ({post_head.c_both, post_head.p_buffer}),
      .out_valid_o(p_expect_valid),
      .out_ready_i(p_pop),
      .out_data_o (p_expect),
      .count_o    (p_expect_count)
  );

  // A POST over both buffers frees each C and P buffer with an event of its own, so its
  // expectation leaves the queue at the second one.
  assign c_free_pop = c_free_event && (!c_free_expect.both || c_free_half_q);
  assign p_pop = p_event && (!p_expect.both || p_free_half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_free_half_q <= 1'b0;
    end else if (sched_board_clear_i) begin
      c_free_half_q <= 1'b0;
    end else if (c_free_event && c_free_expect_valid && c_free_expect.both) begin
      c_free_half_q <= !c_free_half_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_free_half_q <= 1'b0;
    end else if (sched_board_clear_i) begin
      p_free_half_q <= 1'b0;
    end else if (p_event && p_expect_valid && p_expect.both) begin
      p_free_half_q <= !p_free_half_q;
    end
  end

  // O is made READY by the POST that writes its last records, and freed by the last read. A
  // deformable tile holds both halves and frees them with one event.
  kb_fifo #(
      .T    (logic),
      .Depth(ExpectDepth)
  ) u_o_ready_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (post_fire && post_o_write && post_head.o_last),
      .in_ready_o (o_ready_expect_ready),
      .in_data_i  (1'b1),
      .out_valid_o(o_ready_expect_valid),
      .out_ready_i(o_ready_event),
      .out_data_o (o_ready_expect_data),
      .count_o    (o_ready_expect_count)
  );

  kb_fifo #(
      .T    (kb_expect_t),
      .Depth(ExpectDepth)
  ) u_o_free_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (compute_fire && !compute_entry && compute_head.o_last),
      .in_ready_o (o_free_expect_ready),
      .in_data_i  ({!compute_attn, compute_head.o_half}),
      .out_valid_o(o_free_expect_valid),
      .out_ready_i(o_free_event),
      .out_data_o (o_free_expect),
      .count_o    (o_free_expect_count)
  );

  kb_fifo #(
      .T    (logic),
      .Depth(StoreExpectDepth)
  ) u_store_expect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (sched_board_clear_i),
      .in_valid_i (store_fire),
      .in_ready_o (store_expect_ready),
      .in_data_i  (sched_board_store_last_i),
      .out_valid_o(store_expect_valid),
      .out_ready_i(store_event),
      .out_data_o (store_expect_last),
      .count_o    (store_expect_count)
  );

  // token transitions, events first, then the dispatches of this cycle
  always_comb begin
    a_state_d = a_state_q;
    w_state_d = w_state_q;
    p_state_d = p_state_q;
    c_state_d = c_state_q;
    o_state_d = o_state_q;

    if (load_event[LoadAct] && load_expect_valid[LoadAct] && load_expect[LoadAct].last) begin
      a_state_d[load_expect[LoadAct].buffer] = BufReady;
    end
    if (load_event[LoadWgt] && load_expect_valid[LoadWgt] && load_expect[LoadWgt].last) begin
      w_state_d[load_expect[LoadWgt].buffer] = BufReady;
    end
    if (load_event[LoadPof] && load_expect_valid[LoadPof] && load_expect[LoadPof].last) begin
      if (load_expect[LoadPof].ofs) begin
        o_state_d = {BufReady, BufReady};
      end else if (load_expect[LoadPof].rec) begin
        o_state_d[load_expect[LoadPof].buffer] = BufReady;
      end else begin
        p_state_d[load_expect[LoadPof].buffer] = BufReady;
      end
    end
    if (a_event && a_expect_valid) begin
      a_state_d[a_expect_buffer] = BufFree;
    end
    if (w_event && w_expect_valid) begin
      w_state_d[w_expect_buffer] = BufFree;
    end
    if (c_ready_event && c_ready_expect_valid) begin
      c_state_d[c_ready_buffer] = BufReady;
    end
    if (c_free_event && c_free_expect_valid) begin
      c_state_d[c_free_expect.both ? unit_cmd_events_i.c_free_buffer : c_free_expect.buffer] =
          BufFree;
    end
    if (p_event && p_expect_valid) begin
      p_state_d[p_expect.both?unit_cmd_events_i.p_free_buffer : p_expect.buffer] = BufFree;
    end
    if (o_ready_event && o_ready_expect_valid) begin
      o_state_d = {BufReady, BufReady};
    end
    if (o_free_event && o_free_expect_valid) begin
      if (o_free_expect.both) begin
        o_state_d = {BufFree, BufFree};
      end else begin
        o_state_d[o_free_expect.buffer] = BufFree;
      end
    end

    if (load_fire[LoadAct] && load_head[LoadAct].first) begin
      a_state_d[load_head[LoadAct].load.map.buffer] = BufFilling;
    end
    if (load_fire[LoadWgt] && load_head[LoadWgt].first) begin
      w_state_d[load_head[LoadWgt].load.map.buffer] = BufFilling;
    end
    if (load_fire[LoadPof] && load_head[LoadPof].first) begin
      if (load_ofs) begin
        o_state_d = {BufFilling, BufFilling};
      end else if (load_rec) begin
        o_state_d[load_head[LoadPof].load.map.buffer] = BufFilling;
      end else begin
        p_state_d[load_head[LoadPof].load.map.buffer] = BufFilling;
      end
    end
    if (compute_fire && !compute_entry) begin
      if (!compute_sampled) begin
        w_state_d[compute_head.w_buffer] = BufReleasing;
      end
      if (compute_head.a_last) begin
        a_state_d[compute_head.a_buffer] = BufReleasing;
      end
      if (compute_head.c_first && compute_head.pair) begin
        c_state_d = {BufFilling, BufFilling};
      end else if (compute_head.c_first) begin
        c_state_d[compute_head.c_buffer] = BufFilling;
      end
      if (compute_head.o_last && compute_attn) begin
        o_state_d[compute_head.o_half] = BufReleasing;
      end else if (compute_head.o_last) begin
        o_state_d = {BufReleasing, BufReleasing};
      end
    end
    if (post_fire) begin
      c_state_d[post_head.c_buffer] = BufReleasing;
      p_state_d[post_head.p_buffer] = BufReleasing;
      if (post_head.c_both) begin
        c_state_d = {BufReleasing, BufReleasing};
        p_state_d = {BufReleasing, BufReleasing};
      end
      if (post_o_write && post_head.o_first) begin
        o_state_d = {BufFilling, BufFilling};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_state_q <= {BufFree, BufFree};
      w_state_q <= {BufFree, BufFree};
      p_state_q <= {BufFree, BufFree};
      c_state_q <= {BufFree, BufFree};
      o_state_q <= {BufFree, BufFree};
    end else if (sched_board_clear_i) begin
      a_state_q <= {BufFree, BufFree};
      w_state_q <= {BufFree, BufFree};
      p_state_q <= {BufFree, BufFree};
      c_state_q <= {BufFree, BufFree};
      o_state_q <= {BufFree, BufFree};
    end else begin
      a_state_q <= a_state_d;
      w_state_q <= w_state_d;
      p_state_q <= p_state_d;
      c_state_q <= c_state_d;
      o_state_q <= o_state_d;
    end
  end

  assign board_sched_load_ok_o = load_ok;
  assign board_sched_compute_ok_o = compute_ok;
  assign board_sched_post_ok_o = post_ok;
  assign board_sched_store_ok_o = store_ok;

  // descriptors complete in order, each by its last store
  assign board_sched_desc_complete_o = store_event && store_expect_valid && store_expect_last;

  assign board_sched_empty_o = !(|load_expect_valid) && !a_expect_valid && !w_expect_valid
      && !c_ready_expect_valid && !c_free_expect_valid && !p_expect_valid
      && !o_ready_expect_valid && !o_free_expect_valid && !store_expect_valid;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_counts;
  assign unused_counts = ^{
    load_expect_count,
    a_expect_count,
    w_expect_count,
    c_ready_expect_count,
    c_free_expect_count,
    p_expect_count,
    o_ready_expect_count,
    o_free_expect_count,
    o_ready_expect_data,
    unit_cmd_events_i.o_free_half,
    store_expect_count,
    unit_cmd_events_i.a_free_buffer,
    unit_cmd_events_i.w_free_buffer,
    unit_cmd_events_i.c_ready_buffer,
    unit_cmd_events_i.c_free_buffer,
    unit_cmd_events_i.p_free_buffer
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
