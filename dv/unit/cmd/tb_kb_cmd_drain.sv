module tb_kb_cmd_drain;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 50_000;
  localparam int LayerCycles = 2_000;
  localparam int LatencyMax = 12;

  // what starts the drain
  localparam int CauseAbort = 0;
  localparam int CauseActEcc = 1;
  localparam int CauseWgtEcc = 2;
  localparam int Causes = 3;

  // the load that completes in the first drain cycle
  localparam int KindAct = 0;
  localparam int KindWgt = 1;
  localparam int KindPar = 2;
  localparam int KindOfs = 3;
  localparam int Kinds = 4;

  // engine completions, each kind in order
  localparam int EvLoadAct = 0;
  localparam int EvLoadWgt = 1;
  localparam int EvLoadPof = 2;
  localparam int EvAFree = 3;
  localparam int EvWFree = 4;
  localparam int EvCReady = 5;
  localparam int EvCFree = 6;
  localparam int EvPFree = 7;
  localparam int EvStore = 8;
  localparam int EvKinds = 9;

  typedef struct {
    int buffer;
    int due;
  } event_t;

  logic clk;
  logic rst_n;

  // walker side
  logic walk_start;
  logic [LoadClasses-1:0] walk_load_valid;
  kb_load_t walk_load;
  logic walk_load_first;
  logic walk_load_last;
  logic [LoadClasses-1:0] walk_load_ready;
  logic walk_compute_valid;
  kb_compute_t walk_compute;
  logic walk_compute_ready;
  logic walk_post_valid;
  kb_post_t walk_post;
  logic walk_post_ready;
  logic walk_store_valid;
  kb_cmd_store_t walk_store;
  logic walk_store_ready;
  logic sched_run;
  logic sched_idle;
  logic sched_room;
  logic o_post_queued;

  // client side
  logic abort_request;
  logic sched_complete;
  logic sched_irq_en;
  logic sched_busy;
  logic sched_idle_all;
  logic drain_active;
  logic drain_aborting;
  logic drain_error_event;
  kb_err_e drain_error_code;
  logic [RoiIdxW-1:0] drain_error_roi;
  logic drain_abort_event;

  // engines
  logic [LoadClasses-1:0] load_valid;
  kb_load_t [LoadClasses-1:0] load;
  logic [LoadClasses-1:0] load_ready;
  logic [LoadClasses-1:0] load_block;
  logic compute_valid;
  kb_compute_t compute;
  logic compute_ready;
  logic post_valid;
  kb_post_t post;
  logic post_ready;
  logic store_valid;
  kb_store_t store;
  logic store_ready;
  kb_events_t events;
  logic [LoadClasses-1:0] placed_done;
  kb_events_t unit_events;
  logic act_ue;
  logic wgt_ue;
  logic dma_idle;
  logic dma_drain_q;
  logic abort;
  logic clear;

  kb_load_t expect_load_q[LoadClasses][$];
  kb_compute_t expect_compute_q[$];
  kb_post_t expect_post_q[$];
  kb_store_t expect_store_q[$];
  event_t pending_q[EvKinds][$];
  bit hold_loads;
  int outstanding;
  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;
  int completes;
  int posts_taken;
  int stores_done;
  int drains;

  kb_cmd_sched u_sched (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .client_sched_abort_i      (abort_request),
      .client_sched_clear_i      (1'b0),
      .sched_client_complete_o   (sched_complete),
      .sched_client_irq_en_o     (sched_irq_en),
      .sched_client_busy_o       (sched_busy),
      .sched_client_idle_o       (sched_idle_all),
      .drain_client_active_o     (drain_active),
      .drain_client_aborting_o   (drain_aborting),
      .drain_client_error_event_o(drain_error_event),
      .drain_client_error_code_o (drain_error_code),
      .drain_client_error_roi_o  (drain_error_roi),
      .drain_client_abort_event_o(drain_abort_event),
      .walk_sched_start_i        (walk_start),
      .walk_sched_irq_en_i       (1'b1),
      .walk_sched_error_i        (1'b0),
      .walk_sched_error_code_i   (ErrNone),
      .walk_sched_roi_error_i    (1'b0),
      .walk_sched_roi_index_i    ('0),
      .walk_sched_load_valid_i   (walk_load_valid),
      .walk_sched_load_i         (walk_load),
      .walk_sched_load_first_i   (walk_load_first),
      .walk_sched_load_last_i    (walk_load_last),
      .sched_walk_load_ready_o   (walk_load_ready),
      .walk_sched_compute_valid_i(walk_compute_valid),
      .walk_sched_compute_i      (walk_compute),
      .sched_walk_compute_ready_o(walk_compute_ready),
      .walk_sched_post_valid_i   (walk_post_valid),
      .walk_sched_post_i         (walk_post),
      .sched_walk_post_ready_o   (walk_post_ready),
      .walk_sched_store_valid_i  (walk_store_valid),
      .walk_sched_store_i        (walk_store),
      .sched_walk_store_ready_o  (walk_store_ready),
      .sched_walk_run_o          (sched_run),
      .sched_walk_idle_o         (sched_idle),
      .sched_walk_room_o         (sched_room),
      .sched_walk_o_post_queued_o(o_post_queued),
      .cmd_dma_desc_valid_i      (1'b0),
      .cmd_dma_desc_ready_i      (1'b0),
      .cmd_dma_load_valid_o      (load_valid),
      .cmd_dma_load_o            (load),
      .cmd_dma_load_ready_i      (load_ready),
      .cmd_dma_store_valid_o     (store_valid),
      .cmd_dma_store_o           (store),
      .cmd_dma_store_ready_i     (store_ready),
      .cmd_seq_compute_valid_o   (compute_valid),
      .cmd_seq_compute_o         (compute),
      .cmd_seq_compute_ready_i   (compute_ready),
      .cmd_vpu_post_valid_o      (post_valid),
      .cmd_vpu_post_o            (post),
      .cmd_vpu_post_ready_i      (post_ready),
      .unit_cmd_events_i         (unit_events),
      .dma_cmd_error_i           (1'b0),
      .dma_cmd_error_write_i     (1'b0),
      .dma_cmd_idle_i            (dma_idle),
      .spad_sched_ue_i           (act_ue),
      .wspad_sched_ue_i          (wgt_ue),
      .cmd_all_abort_o           (abort),
      .cmd_all_clear_o           (clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("cmd_drain: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  function automatic int kind_class(int kind);
    unique case (kind)
      KindAct: return int'(LoadAct);
      KindWgt: return int'(LoadWgt);
      default: return int'(LoadPof);
    endcase
  endfunction

  function automatic kb_load_t make_load(int kind, bit buffer);
    kb_load_t result;
    result = '0;
    result.box.base = 40'h01_0000_0000 + AxiAddrW'(kind * 40'h10_0000) + AxiAddrW'(buffer * 4096);
    result.box.elem_bytes = 5'd16;
    result.box.elem_last_bytes = 5'd16;
    result.box.count0 = 16'd8;
    result.box.count1 = 16'd1;
    result.box.count2 = 16'd1;
    result.box.count3 = 16'd1;
    result.box.stride0 = 32'd16;
    unique case (kind)
      KindAct: result.map.dst = DstAct;
      KindWgt: result.map.dst = DstWgt;
      KindPar: result.map.dst = DstPar;
      default: result.map.dst = DstOfs;
    endcase
    result.map.buffer = (kind == KindOfs) ? 1'b0 : buffer;
    return result;
  endfunction

  function automatic kb_compute_t make_compute(bit a_buffer, bit w_buffer, bit c_buffer);
    kb_compute_t result;
    result = '0;
    result.op = OpConv;
    result.kernel_h = 3'd1;
    result.kernel_w = 3'd1;
    result.stride_h = 2'd1;
    result.stride_w = 2'd1;
    result.dil_h = 3'd1;
    result.dil_w = 3'd1;
    result.tile_w = 8'd4;
    result.tile_h = 8'd2;
    result.a_buffer = a_buffer;
    result.w_buffer = w_buffer;
    result.c_buffer = c_buffer;
    result.blocks = 6'd1;
    result.c_first = 1'b1;
    result.c_last = 1'b1;
    result.a_last = 1'b1;
    result.codebook = CodebookPlain;
    return result;
  endfunction

  function automatic kb_post_t make_post(bit c_buffer, bit p_buffer);
    kb_post_t result;
    result = '0;
    result.c_buffer = c_buffer;
    result.p_buffer = p_buffer;
    result.tile_w = 8'd4;
    result.tile_h = 8'd2;
    result.groups = 2'd1;
    result.last_group_channels = 5'd16;
    result.clip_min = 8'h80;
    result.clip_max = 8'h7f;
    return result;
  endfunction

  function automatic kb_store_t make_store(int layer);
    kb_store_t result;
    result = '0;
    result.box.base = 40'h02_0000_0000 + AxiAddrW'(layer * 4096);
    result.box.elem_bytes = 5'd16;
    result.box.elem_last_bytes = 5'd16;
    result.box.count0 = 16'd8;
    result.box.count1 = 16'd1;
    result.box.count2 = 16'd1;
    result.box.count3 = 16'd1;
    result.box.stride0 = 32'd16;
    return result;
  endfunction

  // engine model
  function automatic void complete(int kind, int buffer);
    event_t entry;
    int due;
    due = cycle + 1 + $urandom_range(0, LatencyMax);
    if (pending_q[kind].size() != 0 && pending_q[kind][$].due > due) begin
      due = pending_q[kind][$].due;
    end
    entry.buffer = buffer;
    entry.due = due;
    pending_q[kind].push_back(entry);
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    for (int k = 0; k < EvKinds; k++) total += pending_q[k].size();
    return total;
  endfunction

  always_comb begin
    unit_events = events;
    unit_events.load_done = events.load_done | placed_done;
  end

  // A load or store taken by the DMA is outstanding until its completion, and a drain drops
  // them all from the cycle after cmd_all_abort rises, as in the DMA.
  assign dma_idle = (outstanding == 0) || dma_drain_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_drain_q <= 1'b0;
    end else if (clear) begin
      dma_drain_q <= 1'b0;
    end else if (abort) begin
      dma_drain_q <= 1'b1;
    end
  end

  always_comb begin
    load_ready = ~load_block;
    compute_ready = 1'b1;
    post_ready = 1'b1;
    store_ready = 1'b1;
  end

  always @(posedge clk) begin
    kb_events_t next;
    int taken;
    int posts;
    int stores;
    if (rst_n) begin
      cycle <= cycle + 1;
      taken  = outstanding;
      posts  = posts_taken;
      stores = stores_done;
      next   = '0;

      if (clear) begin
        for (int k = 0; k < EvKinds; k++) pending_q[k].delete();
        for (int c = 0; c < LoadClasses; c++) expect_load_q[c].delete();
        expect_compute_q.delete();
        expect_post_q.delete();
        expect_store_q.delete();
        taken = 0;
      end else begin
        for (int c = 0; c < LoadClasses; c++) begin
          if (unit_events.load_done[c]) taken--;
          if (load_valid[c] && load_ready[c]) begin
            check(expect_load_q[c].size() != 0, $sformatf("a load of class %0d too many", c));
            if (expect_load_q[c].size() != 0) begin
              kb_load_t expected;
              expected = expect_load_q[c].pop_front();
              check(load[c] == expected, $sformatf(
                    "load of class %0d %p, expected %p", c, load[c], expected));
            end
            taken++;
            if (!hold_loads) complete(EvLoadAct + c, 0);
          end
        end
        if (unit_events.store_done) taken--;
        if (compute_valid && compute_ready) begin
          check(expect_compute_q.size() != 0, "a COMPUTE too many");
          if (expect_compute_q.size() != 0) begin
            check(compute == expect_compute_q.pop_front(), "COMPUTE fields");
          end
          complete(EvCReady, int'(compute.c_buffer));
          complete(EvWFree, int'(compute.w_buffer));
          if (compute.a_last) complete(EvAFree, int'(compute.a_buffer));
        end
        if (post_valid && post_ready) begin
          check(expect_post_q.size() != 0, "a POST too many");
          if (expect_post_q.size() != 0) begin
            check(post == expect_post_q.pop_front(), "POST fields");
          end
          posts++;
          complete(EvCFree, int'(post.c_buffer));
          complete(EvPFree, int'(post.p_buffer));
        end
        if (store_valid && store_ready) begin
          check(expect_store_q.size() != 0, "a STORE too many");
          if (expect_store_q.size() != 0) begin
            check(store == expect_store_q.pop_front(), "STORE fields");
          end
          taken++;
          complete(EvStore, 0);
        end

        // the events of the next cycle, a store only after the POST that feeds it
        for (int k = 0; k < EvKinds; k++) begin
          bit present;
          present = (pending_q[k].size() != 0) && (pending_q[k][0].due <= cycle + 1);
          if (k == EvStore) present = present && (posts > stores);
          if (present) begin
            event_t head;
            head = pending_q[k].pop_front();
            unique case (k)
              EvLoadAct: next.load_done[LoadAct] = 1'b1;
              EvLoadWgt: next.load_done[LoadWgt] = 1'b1;
              EvLoadPof: next.load_done[LoadPof] = 1'b1;
              EvAFree: begin
                next.a_free = 1'b1;
                next.a_free_buffer = head.buffer[0];
              end
              EvWFree: begin
                next.w_free = 1'b1;
                next.w_free_buffer = head.buffer[0];
              end
              EvCReady: begin
                next.c_ready = 1'b1;
                next.c_ready_buffer = head.buffer[0];
              end
              EvCFree: begin
                next.c_free = 1'b1;
                next.c_free_buffer = head.buffer[0];
              end
              EvPFree: begin
                next.p_free = 1'b1;
                next.p_free_buffer = head.buffer[0];
              end
              default: begin
                next.store_done = 1'b1;
                stores++;
              end
            endcase
          end
        end
      end
      if (sched_complete) completes++;
      outstanding <= taken;
      posts_taken <= posts;
      stores_done <= stores;
      events <= next;
    end
  end

  // walker side handshakes
  // each handshake starts at a clock edge and ends at the edge that completes it
  task automatic start_descriptor();
    @(posedge clk);
    walk_start <= 1'b1;
    do @(negedge clk); while (!sched_room);
    @(posedge clk);
    walk_start <= 1'b0;
  endtask

  task automatic push_load(int kind, bit buffer);
    int c;
    kb_load_t entry;
    c = kind_class(kind);
    entry = make_load(kind, buffer);
    expect_load_q[c].push_back(entry);
    @(posedge clk);
    walk_load_valid <= '0;
    walk_load_valid[c] <= 1'b1;
    walk_load <= entry;
    walk_load_first <= 1'b1;
    walk_load_last <= 1'b1;
    do @(negedge clk); while (!walk_load_ready[c]);
    @(posedge clk);
    walk_load_valid <= '0;
  endtask

  task automatic push_compute(kb_compute_t entry);
    expect_compute_q.push_back(entry);
    @(posedge clk);
    walk_compute_valid <= 1'b1;
    walk_compute <= entry;
    do @(negedge clk); while (!walk_compute_ready);
    @(posedge clk);
    walk_compute_valid <= 1'b0;
  endtask

  task automatic push_post(kb_post_t entry);
    expect_post_q.push_back(entry);
    @(posedge clk);
    walk_post_valid <= 1'b1;
    walk_post <= entry;
    do @(negedge clk); while (!walk_post_ready);
    @(posedge clk);
    walk_post_valid <= 1'b0;
  endtask

  task automatic push_store(kb_store_t entry);
    expect_store_q.push_back(entry);
    @(posedge clk);
    walk_store_valid <= 1'b1;
    walk_store <= '{store: entry, desc_last: 1'b1};
    do @(negedge clk); while (!walk_store_ready);
    @(posedge clk);
    walk_store_valid <= 1'b0;
  endtask

  function automatic bit board_free();
    return (u_sched.u_board.a_state_q == {BufFree, BufFree})
        && (u_sched.u_board.w_state_q == {BufFree, BufFree})
        && (u_sched.u_board.p_state_q == {BufFree, BufFree})
        && (u_sched.u_board.c_state_q == {BufFree, BufFree})
        && (u_sched.u_board.o_state_q == {BufFree, BufFree});
  endfunction

  // One layer of one tile through every queue: window, weights and parameters, one COMPUTE,
  // one POST and the STORE that completes the descriptor.
  task automatic run_layer(string name, int layer);
    bit a_buffer;
    bit w_buffer;
    bit c_buffer;
    bit p_buffer;
    int completes_before;
    int waited;
    a_buffer = 1'($urandom_range(0, 1));
    w_buffer = 1'($urandom_range(0, 1));
    c_buffer = 1'($urandom_range(0, 1));
    p_buffer = 1'($urandom_range(0, 1));
    completes_before = completes;
    check(sched_run && !u_sched.stop, $sformatf("%s: the scheduler does not run", name));
    start_descriptor();
    push_load(KindAct, a_buffer);
    push_load(KindWgt, w_buffer);
    push_load(KindPar, p_buffer);
    push_compute(make_compute(a_buffer, w_buffer, c_buffer));
    push_post(make_post(c_buffer, p_buffer));
    push_store(make_store(layer));
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (((completes == completes_before) || !sched_idle_all || (pending_total() != 0)) &&
               (waited < LayerCycles));
    check(completes == completes_before + 1, $sformatf(
          "%s: %0d descriptors completed, expected 1", name, completes - completes_before));
    check(sched_idle_all && !sched_busy, $sformatf("%s: work left in the scheduler", name));
    check(board_free(), $sformatf("%s: a buffer is not free after the layer", name));
    for (int c = 0; c < LoadClasses; c++) begin
      check(expect_load_q[c].size() == 0, $sformatf("%s: a load of class %0d missing", name, c));
    end
    check(expect_compute_q.size() == 0 && expect_post_q.size() == 0 && expect_store_q.size() == 0,
          $sformatf("%s: an instruction missing", name));
  endtask

  // A load taken before the drain completes in the drain's first cycle. With held set, a second
  // load of the class is offered and held before the drain and taken in that same cycle.
  task automatic drain_case(string name, int kind, int cause, bit held);
    int errors_before;
    int c;
    bit buffer;
    int gap;
    errors_before = errors;
    c = kind_class(kind);
    buffer = 1'($urandom_range(0, 1));
    gap = $urandom_range(2, 5);
    check(board_free() && !u_sched.stop, $sformatf("%s: not idle at the start", name));

    hold_loads = 1'b1;
    start_descriptor();
    load_block[c] <= held;
    push_load(kind, buffer);
    if (held) begin
      push_load(kind, !buffer);
    end

    // the first load's handshake, then the second load offered and held
    load_block[c] <= 1'b0;
    do @(negedge clk); while (!(load_valid[c] && load_ready[c]));
    @(posedge clk);
    load_block[c] <= held;
    repeat (gap) @(negedge clk);
    if (held) begin
      check(load_valid[c] && !load_ready[c], $sformatf("%s: the second load is not held", name));
    end

    // the drain's cause, then the completion in the first drain cycle
    @(posedge clk);
    abort_request <= (cause == CauseAbort);
    act_ue <= (cause == CauseActEcc);
    wgt_ue <= (cause == CauseWgtEcc);
    @(negedge clk);
    check(!u_sched.stop && !abort, $sformatf("%s: the drain started early", name));
    @(posedge clk);
    abort_request <= 1'b0;
    act_ue <= 1'b0;
    wgt_ue <= 1'b0;
    placed_done[c] <= 1'b1;
    load_block[c] <= 1'b0;
    @(negedge clk);
    check(u_sched.stop && abort, $sformatf(
          "%s: the completion is not in the first drain cycle", name));
    if (held) begin
      check(load_valid[c] && load_ready[c], $sformatf(
            "%s: the held load is not taken in the first drain cycle", name));
    end
    @(posedge clk);
    placed_done <= '0;
    @(negedge clk);

    // the scoreboard keeps the buffer filling until the clear
    unique case (kind)
      KindAct:
      check(u_sched.u_board.a_state_q[buffer] == BufFilling, $sformatf(
            "%s: activation buffer %0d left FILLING in the drain", name, buffer));
      KindWgt:
      check(u_sched.u_board.w_state_q[buffer] == BufFilling, $sformatf(
            "%s: weight buffer %0d left FILLING in the drain", name, buffer));
      KindPar:
      check(u_sched.u_board.p_state_q[buffer] == BufFilling, $sformatf(
            "%s: parameter buffer %0d left FILLING in the drain", name, buffer));
      default:
      check(u_sched.u_board.o_state_q == {BufFilling, BufFilling}, $sformatf(
            "%s: offset buffer left FILLING in the drain", name));
    endcase

    do @(negedge clk); while (!(drain_abort_event || drain_error_event));
    drains++;
    if (cause == CauseAbort) begin
      check(drain_abort_event && !drain_error_event, $sformatf("%s: no abort event", name));
    end else begin
      check(drain_error_event && !drain_abort_event, $sformatf("%s: no error event", name));
      check(drain_error_code == ((cause == CauseActEcc) ? ErrEccAct : ErrEccWgt), $sformatf(
            "%s: error code %s", name, drain_error_code.name()));
    end
    @(negedge clk);
    check(!u_sched.stop && board_free() && sched_idle_all && !sched_busy, $sformatf(
          "%s: not cleared after the drain", name));
    hold_loads = 1'b0;

    // a new layer runs through the board after the clear
    run_layer(name, drains);
    finish_test(name, errors_before);
  endtask

  function automatic string kind_name(int kind);
    unique case (kind)
      KindAct: return "act";
      KindWgt: return "wgt";
      KindPar: return "par";
      default: return "ofs";
    endcase
  endfunction

  function automatic string cause_name(int cause);
    unique case (cause)
      CauseAbort: return "abort";
      CauseActEcc: return "act_ue";
      default: return "wgt_ue";
    endcase
  endfunction

  initial begin
    int seed;
    int errors_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    walk_start = 1'b0;
    walk_load_valid = '0;
    walk_load = '0;
    walk_load_first = 1'b0;
    walk_load_last = 1'b0;
    walk_compute_valid = 1'b0;
    walk_compute = '0;
    walk_post_valid = 1'b0;
    walk_post = '0;
    walk_store_valid = 1'b0;
    walk_store = '0;
    abort_request = 1'b0;
    act_ue = 1'b0;
    wgt_ue = 1'b0;
    events = '0;
    placed_done = '0;
    load_block = '0;
    hold_loads = 1'b0;
    outstanding = 0;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    completes = 0;
    posts_taken = 0;
    stores_done = 0;
    drains = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    errors_before = errors;
    run_layer("drain_layer_before", 0);
    finish_test("drain_layer_before", errors_before);

    for (int cause = 0; cause < Causes; cause++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        drain_case($sformatf("drain_%s_%s", cause_name(cause), kind_name(kind)), kind, cause,
                   kind != KindOfs);
      end
    end

    $display("cmd_drain: %0d drains, %0d checks, %0d wrong", drains, checks, errors);
    $display("cmd_drain: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
