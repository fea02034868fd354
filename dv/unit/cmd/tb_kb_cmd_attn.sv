module tb_kb_cmd_attn;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 400_000;
  localparam int LatencyMax = 40;

  typedef struct {
    kb_load_t load;
    bit       first;
    bit       last;
  } load_t;

  typedef struct {
    int kind;
    int buffer;
    int due;
  } event_t;

  // event kinds, each completed in order within its kind
  localparam int EvLoadAct = 0;
  localparam int EvLoadPof = 1;
  localparam int EvAFree = 2;
  localparam int EvCReady = 3;
  localparam int EvOFree = 4;
  localparam int EvCFree = 5;
  localparam int EvPFree = 6;
  localparam int EvStore = 7;
  localparam int EvKinds = 8;

  logic clk;
  logic rst_n;

  // walker and scheduler
  logic decode_valid;
  kb_layer_t decode_layer;
  logic decode_ready;
  logic sched_run;
  logic sched_idle;
  logic sched_room;
  logic o_post_queued;
  logic walk_start;
  logic walk_irq_en;
  logic walk_error;
  kb_err_e walk_error_code;
  logic walk_roi_error;
  logic [RoiIdxW-1:0] walk_roi_index;
  logic walk_roi_start;
  logic [RoiIdxW-1:0] walk_roi_start_index;
  logic walk_cut;
  kb_resume_t walk_resume;
  logic walk_roi_ready;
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
  logic walk_busy;
  logic [RingIdxW-1:0] head;
  logic halted;
  kb_cmd_status_t status;
  logic sched_complete;
  logic sched_irq_en;
  logic sched_busy;
  logic sched_idle_all;
  logic drain_active;
  logic drain_aborting;
  logic drain_abort_event;
  logic drain_error_event;
  kb_err_e drain_error_code;
  logic [RoiIdxW-1:0] drain_error_roi;

  // client 0's head and halt, kept here as the arbiter keeps them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head   <= '0;
      halted <= 1'b0;
    end else begin
      if (sched_complete) begin
        head <= head + 1'b1;
      end
      if (drain_error_event) begin
        halted <= 1'b1;
      end else if (1'b0) begin
        halted <= 1'b0;
      end
    end
  end

  always_comb begin
    status = '0;
    status.head = head;
    status.halted = halted;
    status.error_event = drain_error_event;
    status.error_code = drain_error_code;
    status.error_index = head;
    status.error_roi = drain_error_roi;
  end

  // engines
  logic [LoadClasses-1:0] load_valid;
  kb_load_t [LoadClasses-1:0] load;
  logic [LoadClasses-1:0] load_ready;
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
  logic abort;
  logic clear;

  load_t expect_act_q[$];
  load_t expect_pof_q[$];
  kb_compute_t expect_compute_q[$];
  kb_post_t expect_post_q[$];
  kb_cmd_store_t expect_store_q[$];
  event_t pending_q[EvKinds][$];
  bit [EvKinds-1:0] presented_q;
  int cycle;
  int errors;
  int checks;
  int layers_done;
  int posts_taken;
  int stores_done;
  int ready_percent;

  // cut and resume, driven into the attention walker
  logic cut_request;
  kb_resume_t resume_start;
  int stores_emitted;

  kb_cmd_walker u_walker (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .client_walk_enable_i      (1'b1),
      .client_walk_cut_i         (cut_request),
      .client_walk_resume_i      (resume_start),
      .walk_client_cut_o         (walk_cut),
      .walk_client_resume_o      (walk_resume),
      .decode_walk_valid_i       (decode_valid),
      .decode_walk_layer_i       (decode_layer),
      .walk_decode_ready_o       (decode_ready),
      .sched_walk_run_i          (sched_run),
      .sched_walk_idle_i         (sched_idle),
      .sched_walk_room_i         (sched_room),
      .sched_walk_o_post_queued_i(o_post_queued),
      .walk_sched_start_o        (walk_start),
      .walk_sched_irq_en_o       (walk_irq_en),
      .walk_sched_error_o        (walk_error),
      .walk_sched_error_code_o   (walk_error_code),
      .walk_sched_roi_error_o    (walk_roi_error),
      .walk_sched_roi_index_o    (walk_roi_index),
      .walk_roi_start_o          (walk_roi_start),
      .walk_roi_start_index_o    (walk_roi_start_index),
      .roi_walk_valid_i          (1'b0),
      .roi_walk_rec_i            ('0),
      .walk_roi_ready_o          (walk_roi_ready),
      .walk_sched_load_valid_o   (walk_load_valid),
      .walk_sched_load_o         (walk_load),
      .walk_sched_load_first_o   (walk_load_first),
      .walk_sched_load_last_o    (walk_load_last),
      .sched_walk_load_ready_i   (walk_load_ready),
      .walk_sched_compute_valid_o(walk_compute_valid),
      .walk_sched_compute_o      (walk_compute),
      .sched_walk_compute_ready_i(walk_compute_ready),
      .walk_sched_post_valid_o   (walk_post_valid),
      .walk_sched_post_o         (walk_post),
      .sched_walk_post_ready_i   (walk_post_ready),
      .walk_sched_store_valid_o  (walk_store_valid),
      .walk_sched_store_o        (walk_store),
      .sched_walk_store_ready_i  (walk_store_ready),
      .walk_busy_o               (walk_busy)
  );

  kb_cmd_sched u_sched (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .client_sched_abort_i      (1'b0),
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
      .walk_sched_irq_en_i       (walk_irq_en),
      .walk_sched_error_i        (walk_error),
      .walk_sched_error_code_i   (walk_error_code),
      .walk_sched_roi_error_i    (walk_roi_error),
      .walk_sched_roi_index_i    (walk_roi_index),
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
      .unit_cmd_events_i         (events),
      .dma_cmd_error_i           (1'b0),
      .dma_cmd_error_write_i     (1'b0),
      .dma_cmd_idle_i            (1'b1),
      .spad_sched_ue_i           (1'b0),
      .wspad_sched_ue_i          (1'b0),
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
      $display("cmd_attn: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // A layer as the decoder hands it over, with its fields set from the shape below.
  function automatic kb_layer_t attn_layer(int levels, int points, int head_groups, int heads,
                                           int out_w, int out_h, int tile_w, bit [3:0] live,
                                           int seed);
    kb_layer_t layer;
    int groups;
    int spad;
    layer = '0;
    groups = head_groups * heads;
    layer.error = ErrNone;
    layer.irq_en = 1'b1;
    layer.op = OpAttn;
    layer.attn = 1'b1;
    layer.out_w = DimW'(out_w);
    layer.out_h = DimW'(out_h);
    layer.tile_w = 8'(tile_w);
    layer.tile_h = 8'd1;
    layer.levels_last = AttnLevelW'(levels - 1);
    layer.points_last = AttnPointW'(points - 1);
    layer.level_points = 5'(levels * points);
    layer.head_groups_last = 2'(head_groups - 1);
    layer.ref_word = OfsHalfAddrW'(ceil_div(tile_w * levels * points, 2));
    layer.tile_last_w = 8'((out_w % tile_w == 0) ? tile_w : out_w % tile_w);
    layer.rec_tile_step = RecStepW'(tile_w * levels * points * 8);
    layer.rec_last_step = RecStepW'(int'(layer.tile_last_w) * levels * points * 8);
    layer.og_last = OgW'(ceil_div(groups, 2) - 1);
    layer.last_og_single = groups[0];
    layer.relu = seed[0];
    layer.out_zero_point = 8'(seed);
    layer.clip_min = 8'h80;
    layer.clip_max = 8'h7f;
    layer.out_base = 40'h12_3450_0000 + AxiAddrW'(seed * 4096);
    layer.out_pixel_stride = 32'd16 * 32'(groups);
    layer.out_row_stride = 32'd16 * 32'(groups * out_w) + 32'd256;
    layer.out_group_stride = 32'd16;
    layer.out_col_step = AxiAddrW'(tile_w) * AxiAddrW'(layer.out_pixel_stride);
    layer.out_row_step = AxiAddrW'(layer.out_row_stride);
    layer.par_base = 40'h00_0fff_ff80;
    layer.ofs_base = 40'h07_ffff_fff8 - AxiAddrW'(seed * 8);
    layer.ofs_pixel_stride = 32'(out_w * out_h * levels * points * 8) + 32'h0010_0008;
    layer.ofs_wgt_base = 40'h03_0000_0004;
    spad = 0;
    for (int l = 0; l < AttnLevels; l++) begin
      int w;
      int h;
      w = (l < levels) && live[l] ? 3 + 2 * l + seed % 3 : 0;
      h = (l < levels) && live[l] ? 2 + l : 0;
      layer.level_live[l] = (l < levels) && live[l];
      layer.levels[l].line_base = LineAddrW'(36'h1_0000) * LineAddrW'(l + 1);
      layer.levels[l].line_row_stride = LineStrideW'(40 >> l);
      layer.levels[l].line_group_stride = LineStrideW'(28'h0f_0000 + 28'h1_0000 * l);
      layer.levels[l].width = DimW'(40 >> l);
      layer.levels[l].height = DimW'(32 >> l);
      layer.levels[l].window_x = DimW'(l);
      layer.levels[l].window_y = DimW'(1);
      layer.levels[l].window_w = HalfWidthW'(w);
      layer.levels[l].window_h = HalfWidthW'(h);
      layer.levels[l].half_width = HalfWidthW'(ceil_div(w, 2));
      layer.levels[l].spad_base = ActAddrW'(spad);
      spad += ceil_div(w, 2) * ceil_div(h, 2);
      layer.level_window_base[l] = {layer.levels[l].line_base, 4'b0000}
          + AxiAddrW'(16 * (40 >> l)) + AxiAddrW'(16 * l);
    end
    return layer;
  endfunction

  function automatic load_t window_load(kb_layer_t layer, int l, int g, bit buffer, bit first,
                                        bit last);
    load_t e;
    e.load = '0;
    e.first = first;
    e.last = last;
    e.load.box.base = layer.level_window_base[l]
        + AxiAddrW'(g) * AxiAddrW'({layer.levels[l].line_group_stride, 4'b0000});
    e.load.box.elem_bytes = 5'd16;
    e.load.box.elem_last_bytes = 5'd16;
    e.load.box.group_dim = 2'd2;
    e.load.box.count0 = 16'(layer.levels[l].window_w);
    e.load.box.count1 = 16'(layer.levels[l].window_h);
    e.load.box.count2 = 16'd1;
    e.load.box.count3 = 16'd1;
    e.load.box.stride0 = 32'd16;
    e.load.box.stride1 = {layer.levels[l].line_row_stride, 4'b0000};
    e.load.map.dst = DstAct;
    e.load.map.buffer = buffer;
    e.load.map.y_dim = 2'd1;
    e.load.map.half_width = layer.levels[l].half_width;
    e.load.map.word_base = 11'(layer.levels[l].spad_base);
    return e;
  endfunction

  function automatic load_t run_load(logic [AxiAddrW-1:0] base, int bytes, kb_dst_e dst, bit buffer,
                                     int word, bit first, bit last);
    load_t e;
    e.load = '0;
    e.first = first;
    e.last = last;
    e.load.box.base = base;
    e.load.box.elem_bytes = 5'd16;
    e.load.box.elem_last_bytes = 5'(bytes - 16 * (ceil_div(bytes, 16) - 1));
    e.load.box.group_dim = (dst == DstPar) ? 2'd3 : 2'd0;
    e.load.box.count0 = 16'(ceil_div(bytes, 16));
    e.load.box.count1 = 16'd1;
    e.load.box.count2 = 16'd1;
    e.load.box.count3 = 16'd1;
    e.load.box.stride0 = 32'd16;
    e.load.map.dst = dst;
    e.load.map.buffer = buffer;
    e.load.map.word_base = 11'(word);
    return e;
  endfunction

  // Expected instruction streams, from the layer's shape alone. The alternation state is
  // carried over between layers as the walker keeps it.
  bit a_next_m;
  bit p_next_m;
  bit c_next_m;
  bit o_half_m;

  task automatic expect_layer(kb_layer_t layer, kb_attn_resume_t from = '0);
    int levels;
    int points;
    int groups;
    int head_groups;
    bit [3:0] live;
    int last_live;
    bit a_used;
    bit a_group;
    bit group_first;
    levels = int'(layer.levels_last) + 1;
    points = int'(layer.points_last) + 1;
    head_groups = int'(layer.head_groups_last) + 1;
    groups = 2 * (int'(layer.og_last) + 1) - int'(layer.last_og_single);
    live = layer.level_live;
    a_used = (live != 0);
    last_live = -1;
    for (int l = 0; l < levels; l++) begin
      kb_compute_t entry;
      entry = kb_level_entry(layer.levels[l], AttnLevelW'(l));
      expect_compute_q.push_back(entry);
      if (live[l]) last_live = l;
    end

    // windows of group 0, and of group g + 1 after the first tile of group g
    a_group = a_next_m;
    for (int g = int'(from.group); g < groups; g++) begin
      int h;
      h = g / head_groups;
      group_first = 1'b1;
      if ((g == int'(from.group)) && a_used) begin
        bit first;
        first = 1'b1;
        for (int l = 0; l < levels; l++) begin
          if (live[l]) begin
            expect_act_q.push_back(window_load(layer, l, g, a_next_m, first, l == last_live));
            first = 1'b0;
          end
        end
        a_next_m = !a_next_m;
      end
      for (int oy = 0; oy < int'(layer.out_h); oy++) begin
        for (int ox = 0; ox < int'(layer.out_w); ox += int'(layer.tile_w)) begin
          int n;
          int q0;
          bit final_tile;
          bit p_tile;
          kb_compute_t c;
          kb_post_t p;
          kb_cmd_store_t s;
          // tiles before the resume position were stored by the cut run
          if ((g == int'(from.group)) && ((oy < int'(from.row))
              || ((oy == int'(from.row)) && (ox < int'(from.column) * int'(layer.tile_w)))))
            continue;
          n = (int'(layer.out_w) - ox < int'(layer.tile_w)) ? int'(layer.out_w) - ox
              : int'(layer.tile_w);
          q0 = oy * int'(layer.out_w) + ox;
          final_tile = (oy == int'(layer.out_h) - 1) && (ox + n >= int'(layer.out_w));

          expect_pof_q.push_back(run_load(
                                 layer.ofs_base
              + AxiAddrW'(h) * AxiAddrW'(layer.ofs_pixel_stride)
              + AxiAddrW'(q0 * levels * points * 8),
                                 n * levels * points * 8,
                                 DstRec,
                                 o_half_m,
                                 0,
                                 1'b1,
                                 1'b0
                                 ));
          expect_pof_q.push_back(run_load(
                                 layer.ofs_wgt_base + AxiAddrW'(4 * q0),
                                 4 * n,
                                 DstRec,
                                 o_half_m,
                                 int'(layer.ref_word),
                                 1'b0,
                                 1'b1
                                 ));
          expect_pof_q.push_back(run_load(
                                 layer.par_base + AxiAddrW'(256) * AxiAddrW'(g / 2),
                                 16 * ParWords,
                                 DstPar,
                                 p_next_m,
                                 0,
                                 1'b1,
                                 1'b1
                                 ));
          p_tile = p_next_m;
          p_next_m = !p_next_m;

          c = '0;
          c.op = OpAttn;
          c.tile_w = 8'(n);
          c.tile_h = 8'd1;
          c.blocks = 6'd1;
          c.first_group = GroupW'(g);
          c.group_odd = g[0];
          c.a_buffer = a_group;
          c.a_unused = !a_used;
          c.a_last = a_used && final_tile;
          c.c_buffer = c_next_m;
          c.c_first = 1'b1;
          c.c_last = 1'b1;
          c.o_half = o_half_m;
          c.o_last = 1'b1;
          c.levels_last = layer.levels_last;
          c.points_last = layer.points_last;
          c.ref_word = layer.ref_word;
          expect_compute_q.push_back(c);

          p = '0;
          p.c_buffer = c_next_m;
          p.p_buffer = p_tile;
          p.tile_w = 8'(n);
          p.tile_h = 8'd1;
          p.groups = 2'd1;
          p.group_high = g[0];
          p.last_group_channels = 5'd16;
          p.pool = PoolNone;
          p.relu = layer.relu;
          p.out_zero_point = layer.out_zero_point;
          p.clip_min = layer.clip_min;
          p.clip_max = layer.clip_max;
          expect_post_q.push_back(p);

          s = '0;
          s.desc_last = final_tile && (g == groups - 1);
          s.store.box.base = layer.out_base + AxiAddrW'(ox) * AxiAddrW'(layer.out_pixel_stride)
              + AxiAddrW'(oy) * AxiAddrW'(layer.out_row_stride)
              + AxiAddrW'(g) * AxiAddrW'(layer.out_group_stride);
          s.store.box.elem_bytes = 5'd16;
          s.store.box.elem_last_bytes = 5'd16;
          s.store.box.group_dim = 2'd2;
          s.store.box.count0 = 16'(n);
          s.store.box.stride0 = layer.out_pixel_stride;
          s.store.box.count1 = 16'd1;
          s.store.box.stride1 = layer.out_row_stride;
          s.store.box.count2 = 16'd1;
          s.store.box.stride2 = layer.out_group_stride;
          s.store.box.count3 = 16'd1;
          expect_store_q.push_back(s);

          c_next_m = !c_next_m;
          o_half_m = !o_half_m;

          if (group_first && a_used && (g < groups - 1)) begin
            bit first;
            first = 1'b1;
            for (int l = 0; l < levels; l++) begin
              if (live[l]) begin
                expect_act_q.push_back(window_load(layer, l, g + 1, a_next_m, first, l == last_live
                                       ));
                first = 1'b0;
              end
            end
            a_next_m = !a_next_m;
          end
          group_first = 1'b0;
        end
      end
      if (a_used) a_group = !a_group;
    end
  endtask

  // engines: random readiness, completions after random latencies, in order within a kind
  function automatic void complete(int kind, int buffer);
    event_t e;
    int due;
    due = cycle + 1 + $urandom_range(0, LatencyMax);
    if (pending_q[kind].size() != 0 && pending_q[kind][$].due > due) begin
      due = pending_q[kind][$].due;
    end
    e.kind = kind;
    e.buffer = buffer;
    e.due = due;
    pending_q[kind].push_back(e);
  endfunction

  always @(posedge clk) begin
    load_ready <= {
      $urandom_range(0, 99) < ready_percent, 1'b1, $urandom_range(0, 99) < ready_percent
    };
    compute_ready <= ($urandom_range(0, 99) < ready_percent);
    post_ready <= ($urandom_range(0, 99) < ready_percent);
    store_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // instruction checks against the expected streams, and the engines' completions
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int k = 0; k < EvKinds; k++) begin
        if (presented_q[k]) begin
          void'(pending_q[k].pop_front());
        end
      end

      check(!load_valid[LoadWgt], "a weight load in an attention layer");
      if (load_valid[LoadAct] && load_ready[LoadAct]) begin
        load_t e;
        check(expect_act_q.size() != 0, "an activation load beyond the expected ones");
        if (expect_act_q.size() != 0) begin
          e = expect_act_q.pop_front();
          check(load[LoadAct] == e.load, $sformatf(
                "window load %p, expected %p", load[LoadAct], e.load));
          check(
              (u_sched.load_head[LoadAct].first == e.first) && (u_sched.load_head[LoadAct].last
                == e.last),
              "window load roles");
        end
        complete(EvLoadAct, 0);
      end
      if (load_valid[LoadPof] && load_ready[LoadPof]) begin
        load_t e;
        check(expect_pof_q.size() != 0, "a record or parameter load beyond the expected ones");
        if (expect_pof_q.size() != 0) begin
          e = expect_pof_q.pop_front();
          check(load[LoadPof] == e.load, $sformatf(
                "record or parameter load %p, expected %p", load[LoadPof], e.load));
          check(
              (u_sched.load_head[LoadPof].first == e.first) && (u_sched.load_head[LoadPof].last
                == e.last),
              "record load roles");
        end
        complete(EvLoadPof, 0);
      end
      if (compute_valid && compute_ready) begin
        kb_compute_t e;
        check(expect_compute_q.size() != 0, "a COMPUTE beyond the expected ones");
        if (expect_compute_q.size() != 0) begin
          e = expect_compute_q.pop_front();
          check(compute == e, $sformatf("COMPUTE %p, expected %p", compute, e));
        end
        if (!compute.level_entry) begin
          if (compute.a_last) complete(EvAFree, int'(compute.a_buffer));
          complete(EvCReady, int'(compute.c_buffer));
          complete(EvOFree, int'(compute.o_half));
        end
      end
      if (post_valid && post_ready) begin
        kb_post_t e;
        check(expect_post_q.size() != 0, "a POST beyond the expected ones");
        if (expect_post_q.size() != 0) begin
          e = expect_post_q.pop_front();
          check(post == e, $sformatf("POST %p, expected %p", post, e));
        end
        posts_taken <= posts_taken + 1;
        complete(EvCFree, int'(post.c_buffer));
        complete(EvPFree, int'(post.p_buffer));
      end
      if (store_valid && store_ready) begin
        kb_cmd_store_t e;
        check(expect_store_q.size() != 0, "a STORE beyond the expected ones");
        if (expect_store_q.size() != 0) begin
          e = expect_store_q.pop_front();
          check(store == e.store, $sformatf("STORE %p, expected %p", store, e.store));
          check(u_sched.store_head.desc_last == e.desc_last, "STORE end of layer");
        end
        complete(EvStore, 0);
      end
      present_events();
    end
  end

  // the events of the next cycle, registered so that the scheduler samples settled values
  function automatic void present_events();
    kb_events_t next;
    next = '0;
    for (int k = 0; k < EvKinds; k++) begin
      presented_q[k] = (pending_q[k].size() != 0) && (pending_q[k][0].due <= cycle + 1);
      // a store completes only once the POST that feeds it has been taken
      if (k == EvStore) presented_q[k] = presented_q[k] && (posts_taken > stores_done);
      if (presented_q[k]) begin
        unique case (k)
          EvLoadAct: next.load_done[LoadAct] = 1'b1;
          EvLoadPof: next.load_done[LoadPof] = 1'b1;
          EvAFree: begin
            next.a_free = 1'b1;
            next.a_free_buffer = pending_q[k][0].buffer[0];
          end
          EvCReady: begin
            next.c_ready = 1'b1;
            next.c_ready_buffer = pending_q[k][0].buffer[0];
          end
          EvOFree: begin
            next.o_free = 1'b1;
            next.o_free_half = pending_q[k][0].buffer[0];
          end
          EvCFree: begin
            next.c_free = 1'b1;
            next.c_free_buffer = pending_q[k][0].buffer[0];
          end
          EvPFree: begin
            next.p_free = 1'b1;
            next.p_free_buffer = pending_q[k][0].buffer[0];
          end
          default: begin
            next.store_done = 1'b1;
            stores_done++;
          end
        endcase
      end
    end
    events <= next;
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    for (int k = 0; k < EvKinds; k++) total += pending_q[k].size();
    return total;
  endfunction

  task automatic run_layers(kb_layer_t layers[$]);
    int index;
    index = 0;
    foreach (layers[i]) expect_layer(layers[i]);
    while (index < layers.size()) begin
      decode_valid <= 1'b1;
      decode_layer <= layers[index];
      do @(negedge clk); while (!(decode_valid && decode_ready));
      @(posedge clk);
      index++;
    end
    decode_valid <= 1'b0;
    do @(negedge clk); while (walk_busy || !sched_idle || (pending_total() != 0));
    @(posedge clk);
    layers_done += layers.size();
  endtask

  task automatic check_drained(string name);
    check(expect_act_q.size() == 0, $sformatf(
          "%s: %0d window loads missing", name, expect_act_q.size()));
    check(expect_pof_q.size() == 0, $sformatf(
          "%s: %0d record loads missing", name, expect_pof_q.size()));
    check(expect_compute_q.size() == 0, $sformatf(
          "%s: %0d COMPUTEs missing", name, expect_compute_q.size()));
    check(expect_post_q.size() == 0, $sformatf("%s: %0d POSTs missing", name, expect_post_q.size()
          ));
    check(expect_store_q.size() == 0, $sformatf(
          "%s: %0d STOREs missing", name, expect_store_q.size()));
    check(u_sched.u_board.o_state_q == {BufFree, BufFree}, $sformatf(
          "%s: offset halves not free", name));
    check(u_sched.u_board.a_state_q == {BufFree, BufFree}, $sformatf(
          "%s: activation buffers not free", name));
  endtask

  // STOREs the walker has emitted, and a cut requested once they reach cut_after
  int cut_after;
  bit cut_armed;

  always @(posedge clk) begin
    int emitted;
    emitted = stores_emitted;
    if (rst_n && walk_store_valid && walk_store_ready) emitted++;
    stores_emitted <= emitted;
    cut_request <= cut_armed && (emitted >= cut_after);
  end

  function automatic int layer_groups(kb_layer_t layer);
    return 2 * (int'(layer.og_last) + 1) - int'(layer.last_og_single);
  endfunction

  function automatic int row_tiles(kb_layer_t layer);
    return ceil_div(int'(layer.out_w), int'(layer.tile_w));
  endfunction

  function automatic int unit_index(kb_layer_t layer, kb_attn_resume_t position);
    return (int'(position.group) * int'(layer.out_h) + int'(position.row)) * row_tiles(layer) +
        int'(position.column);
  endfunction

  task automatic start_layer(kb_layer_t layer);
    decode_valid <= 1'b1;
    decode_layer <= layer;
    do @(negedge clk); while (!(decode_valid && decode_ready));
    @(posedge clk);
    decode_valid <= 1'b0;
  endtask

  // The switch clear after a cut returns the walker and the scheduler to their reset state, so
  // the testbench resets them once everything emitted has completed.
  task automatic settle_and_clear(string name);
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (walk_busy || (pending_total() != 0) || (|load_valid) || compute_valid || post_valid
          || store_valid)
        quiet = 0;
      else quiet++;
    end
    check(
        (expect_compute_q.size() == expect_post_q.size())
          && (expect_post_q.size() == expect_store_q.size()),
        $sformatf("%s: the cut splits a tile", name));
    expect_act_q.delete();
    expect_pof_q.delete();
    expect_compute_q.delete();
    expect_post_q.delete();
    expect_store_q.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    a_next_m = 1'b0;
    p_next_m = 1'b0;
    c_next_m = 1'b0;
    o_half_m = 1'b0;
  endtask

  // A layer cut after its unit cut_units and resumed from the reported position must emit the
  // uncut layer's stream: the cut run a prefix of each instruction class, the resumed run the
  // rest with fresh toggles. Window loads emitted ahead by the cut run are emitted again.
  task automatic run_cut(kb_layer_t layer, int cut_units, string name);
    kb_attn_resume_t position;
    int unit_count;
    int stores_before;
    bit cut_seen;
    unit_count = layer_groups(layer) * int'(layer.out_h) * row_tiles(layer);
    expect_layer(layer);
    stores_before = stores_emitted;
    cut_after = stores_emitted + cut_units;
    cut_armed = 1'b1;
    start_layer(layer);
    cut_seen = 1'b0;
    do begin
      @(negedge clk);
      if (u_walker.u_attn.attn_walk_cut_o) begin
        cut_seen = 1'b1;
        position = kb_attn_resume_t'(u_walker.u_attn.attn_walk_resume_o);
      end
    end while (walk_busy);
    cut_armed = 1'b0;
    if (cut_units >= unit_count) begin
      check(!cut_seen, $sformatf("%s: a cut after the last unit", name));
      do @(negedge clk); while (!sched_idle || (pending_total() != 0));
      check_drained(name);
      layers_done++;
      return;
    end
    check(cut_seen, $sformatf("%s: no cut", name));
    check(stores_emitted - stores_before == cut_units, $sformatf(
          "%s: %0d tiles before the cut, expected %0d",
          name,
          stores_emitted - stores_before,
          cut_units
          ));
    check(unit_index(layer, position) == cut_units, $sformatf(
          "%s: resume at unit %0d (%p), expected %0d",
          name,
          unit_index(
              layer, position
          ),
          position,
          cut_units
          ));
    $display("cmd_attn: %s: cut after %0d tiles, resumed at group %0d row %0d column %0d", name,
             stores_emitted - stores_before, position.group, position.row, position.column);
    settle_and_clear(name);

    expect_layer(layer, position);
    resume_start = kb_resume_t'(position);
    start_layer(layer);
    @(negedge clk);
    resume_start = '0;
    do @(negedge clk); while (walk_busy || !sched_idle || (pending_total() != 0));
    @(posedge clk);
    check_drained(name);
    layers_done++;
  endtask

  initial begin
    int seed;
    int failed;
    kb_layer_t layers[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    events = '0;
    presented_q = '0;
    decode_valid = 1'b0;
    decode_layer = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    failed = 0;
    layers_done = 0;
    posts_taken = 0;
    stores_done = 0;
    ready_percent = 70;
    a_next_m = 1'b0;
    p_next_m = 1'b0;
    c_next_m = 1'b0;
    o_half_m = 1'b0;
    cut_request = 1'b0;
    cut_armed = 1'b0;
    cut_after = 0;
    resume_start = '0;
    stores_emitted = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // levels, points, groups per head, heads, grid, tile, live windows
    layers = {attn_layer(4, 4, 2, 2, 10, 3, 4, 4'b1111, seed)};
    run_layers(layers);
    check_drained("four levels, clipped tiles");

    layers = {
      attn_layer(3, 3, 1, 3, 7, 2, 3, 4'b0101, seed + 1),
      attn_layer(1, 1, 4, 1, 5, 1, 5, 4'b0000, seed + 2)
    };
    run_layers(layers);
    check_drained("an empty level, then no window, back to back");

    ready_percent = 100;
    layers = {
      attn_layer(2, 4, 1, 1, 9, 1, 16, 4'b0011, seed + 3),
      attn_layer(4, 1, 3, 2, 6, 2, 1, 4'b1000, seed + 4)
    };
    run_layers(layers);
    check_drained("one tile a row, one query a tile");

    // cuts within a group, at group changes and before the last tile, each resumed
    ready_percent = 70;
    run_cut(attn_layer(4, 4, 2, 2, 10, 3, 4, 4'b1111, seed + 5), 5, "cut within group 0");
    run_cut(attn_layer(4, 4, 2, 2, 10, 3, 4, 4'b1111, seed + 6), 9, "cut at a group change");
    run_cut(attn_layer(4, 4, 2, 2, 10, 3, 4, 4'b1111, seed + 7), 22, "cut within group 2");
    run_cut(attn_layer(4, 4, 2, 2, 10, 3, 4, 4'b1111, seed + 8), 35, "cut before the last tile");
    run_cut(attn_layer(3, 3, 1, 3, 7, 2, 3, 4'b0101, seed + 9), 6,
            "cut at a group change, 3 levels");
    run_cut(attn_layer(1, 1, 4, 1, 5, 1, 5, 4'b0000, seed + 10), 2, "cut with no window");
    ready_percent = 100;
    run_cut(attn_layer(4, 1, 3, 2, 6, 2, 1, 4'b1000, seed + 11), 13, "cut of one-query tiles");
    run_cut(attn_layer(2, 4, 1, 1, 9, 1, 16, 4'b0011, seed + 12), 1, "no cut in a one-tile layer");

    if (errors != 0) failed = 1;
    $display("cmd_attn: %0d layers, %0d checks, %0d wrong", layers_done, checks, errors);
    if (failed == 0) begin
      $display("PASS cmd_attn_walk");
    end else begin
      $display("FAIL cmd_attn_walk");
    end
    $display("cmd_attn: %0d passed, %0d failed", 1 - failed, failed);
    $finish;
  end

endmodule
