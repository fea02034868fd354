module tb_kb_cmd_roi;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 400_000;
  localparam int LatencyMax = 40;
  localparam int RecordDelayMax = 12;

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

  // one ROI as the record fetch hands it over, with its scratchpad geometry
  typedef struct {
    kb_roi_rec_t rec;
    int          x;
    int          y;
    int          w;
    int          h;
  } roi_t;

  // event kinds, each completed in order within its kind
  localparam int EvLoadAct = 0;
  localparam int EvLoadPof = 1;
  localparam int EvAFree = 2;
  localparam int EvCReady = 3;
  localparam int EvCFree = 4;
  localparam int EvPFree = 5;
  localparam int EvStore = 6;
  localparam int EvKinds = 7;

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
  logic record_valid;
  kb_roi_rec_t record;
  logic record_ready;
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
      head <= '0;
      halted <= 1'b0;
    end else begin
      if (sched_complete) begin
        head <= head + 1'b1;
      end
      if (drain_error_event) begin
        halted <= 1'b1;
      end else if (host_pulse.error_clear) begin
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
  kb_host_cmd_t host_pulse;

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
  int stores_expected;

  // cut and resume, driven into the ROI walker
  logic cut_request;
  bit cut_armed;
  int cut_after;
  int stores_emitted;
  kb_resume_t resume_start;
  int ready_percent;

  // record source
  roi_t records_q[$];
  int record_wait;

  // window loads and COMPUTEs as the walker hands them over, for the order check
  int unit_of_load_q[$];
  int units_loaded;
  int unit_of_compute_q[$];

  kb_cmd_walker u_walker (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .client_walk_enable_i      (!status.halted),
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
      .roi_walk_valid_i          (record_valid),
      .roi_walk_rec_i            (record),
      .walk_roi_ready_o          (record_ready),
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
      .client_sched_abort_i      (host_pulse.abort_request),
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
      $display("cmd_roi: ERROR cycle %0d layer %0d: %s", cycle, layers_done, what);
    end
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // An ROI layer as the decoder hands it over: the map in level 0, the ROI table base and the
  // output step between ROIs in the offset fields, tile_h x out_row_stride as the row step.
  function automatic kb_layer_t roi_layer(int groups, int rois, int out_w, int out_h, int tile_h,
                                          int samples_log2, int seed);
    kb_layer_t layer;
    layer = '0;
    layer.error = ErrNone;
    layer.irq_en = 1'b1;
    layer.op = OpRoi;
    layer.roi = 1'b1;
    layer.roi_samples_log2 = 2'(samples_log2);
    layer.rois_last = RoiIdxW'(rois - 1);
    layer.roi_groups_last = 4'(groups - 1);
    layer.in_w = DimW'(160 + seed % 7);
    layer.in_h = DimW'(96 + seed % 5);
    layer.out_w = DimW'(out_w);
    layer.out_h = DimW'(out_h);
    layer.tile_w = 8'(out_w);
    layer.tile_h = 8'(tile_h);
    layer.og_last = OgW'(ceil_div(groups, 2) - 1);
    layer.last_og_single = groups[0];
    layer.relu = seed[0];
    layer.out_zero_point = 8'(seed * 3);
    layer.clip_min = 8'h81;
    layer.clip_max = 8'h7e;
    layer.levels[0].line_base = 36'h0_0123_4560 + LineAddrW'(seed);
    layer.levels[0].line_row_stride = LineStrideW'(layer.in_w) + LineStrideW'(3);
    layer.levels[0].line_group_stride = 28'h00_8000 + LineStrideW'(seed * 16);
    layer.levels[0].width = layer.in_w;
    layer.levels[0].height = layer.in_h;
    layer.out_base = 40'hf0_0000_0010 + AxiAddrW'(seed * 4096);
    layer.out_pixel_stride = 32'd16 * 32'(groups);
    layer.out_row_stride = 32'd16 * 32'(groups * out_w) + 32'd64;
    layer.out_group_stride = 32'd16;
    layer.out_row_step = AxiAddrW'(tile_h) * AxiAddrW'(layer.out_row_stride);
    layer.par_base = 40'h00_0fff_ff00;
    layer.ofs_base = 40'h05_0000_0000;
    // a step between ROIs that carries into the upper address half
    layer.ofs_pixel_stride = 32'hfff0_0000 + 32'(seed * 256);
    return layer;
  endfunction

  // A record whose window is w x h at (x, y), or empty for w = 0, with the fetch's derived
  // fields and an affine part that only the ROI entry carries.
  function automatic roi_t roi_record(kb_layer_t layer, int x, int y, int w, int h, int width_bins,
                                      bit error, int seed);
    roi_t r;
    int groups;
    int plane;
    groups = int'(layer.roi_groups_last) + 1;
    r.rec = '0;
    r.rec.affine.p0_x = $signed(32'h0001_8000) + 32'(seed * 1000);
    r.rec.affine.p0_y = $signed(32'h0002_4000) - 32'(seed * 77);
    r.rec.affine.u_x = $signed(32'h0000_f000);
    r.rec.affine.u_y = $signed(-32'sd4096) - 32'(seed);
    r.rec.affine.v_x = $signed(32'h0000_1800);
    r.rec.affine.v_y = $signed(32'h0000_e000) + 32'(seed);
    r.x = (w == 0) ? 0 : x;
    r.y = (w == 0) ? 0 : y;
    r.w = w;
    r.h = (w == 0) ? 0 : h;
    plane = ceil_div(r.h, 2) * ceil_div(r.w, 2);
    r.rec.window_x = DimW'(r.x);
    r.rec.window_y = DimW'(r.y);
    r.rec.window_w = HalfWidthW'(r.w);
    r.rec.window_h = HalfWidthW'(r.h);
    r.rec.half_width = HalfWidthW'(ceil_div(r.w, 2));
    r.rec.plane = PlaneW'(plane);
    r.rec.empty = (w == 0);
    r.rec.groups_fit = (groups * plane <= 1024);
    r.rec.width_bins = 8'(width_bins);
    r.rec.error = error;
    if (error) begin
      r.rec = '0;
      r.rec.error = 1'b1;
    end
    return r;
  endfunction

  // window LOAD of one ROI: all groups, or group g alone
  function automatic load_t window_load(kb_layer_t layer, roi_t r, bit all, int g, bit buffer);
    load_t e;
    int groups;
    groups = int'(layer.roi_groups_last) + 1;
    e.load = '0;
    e.first = 1'b1;
    e.last = 1'b1;
    e.load.box.base = {
      layer.levels[0].line_base + LineAddrW'(r.y) * LineAddrW'(layer.levels[0].line_row_stride)
          + LineAddrW'(r.x) + LineAddrW'(g) * LineAddrW'(layer.levels[0].line_group_stride),
      4'b0000
    };
    e.load.box.elem_bytes = 5'd16;
    e.load.box.elem_last_bytes = 5'd16;
    e.load.box.group_dim = 2'd2;
    e.load.box.count0 = 16'(r.w);
    e.load.box.stride0 = 32'd16;
    e.load.box.count1 = 16'(r.h);
    e.load.box.stride1 = {layer.levels[0].line_row_stride, 4'b0000};
    e.load.box.count2 = all ? 16'(groups) : 16'd1;
    e.load.box.stride2 = {layer.levels[0].line_group_stride, 4'b0000};
    e.load.box.count3 = 16'd1;
    e.load.map.dst = DstAct;
    e.load.map.buffer = buffer;
    e.load.map.y_dim = 2'd1;
    e.load.map.half_width = HalfWidthW'(ceil_div(r.w, 2));
    e.load.map.plane = PlaneW'(ceil_div(r.h, 2) * ceil_div(r.w, 2));
    return e;
  endfunction

  function automatic load_t par_load(logic [AxiAddrW-1:0] base, bit buffer);
    load_t e;
    e.load = '0;
    e.first = 1'b1;
    e.last = 1'b1;
    e.load.box.base = base;
    e.load.box.elem_bytes = 5'd16;
    e.load.box.elem_last_bytes = 5'd16;
    e.load.box.group_dim = 2'd3;
    e.load.box.count0 = 16'(ParWords);
    e.load.box.count1 = 16'd1;
    e.load.box.count2 = 16'd1;
    e.load.box.count3 = 16'd1;
    e.load.box.stride0 = 32'd16;
    e.load.map.dst = DstPar;
    e.load.map.buffer = buffer;
    return e;
  endfunction

  // Expected instruction streams, from the layer and its records alone. The alternation state
  // is carried over between layers as the walker keeps it. Every instruction of the ROIs before
  // a failing record is expected, and nothing of it or after it.
  bit a_next_m;
  bit p_next_m;
  bit c_next_m;

  function automatic void expect_layer(kb_layer_t layer, roi_t rois[$], int first = 0);
    int groups;
    int rows;
    int tile_h;
    int units;
    int loaded;
    bit a_start;
    bit a_unit;
    logic [AxiAddrW-1:0] roi_out;
    groups = int'(layer.roi_groups_last) + 1;
    rows = int'(layer.out_h);
    tile_h = int'(layer.tile_h);
    roi_out = layer.out_base + AxiAddrW'(first) * AxiAddrW'(layer.ofs_pixel_stride);
    units = 0;
    unit_of_load_q.delete();
    unit_of_compute_q.delete();
    units_loaded = 0;
    a_start = a_next_m;

    // Window loads in unit order, each into the other buffer. A unit is an ROI whose window is
    // empty or fits a buffer for all groups, or one group of a larger window.
    for (int r = first; r < rois.size(); r++) begin
      bit fit;
      if (rois[r].rec.error) break;
      fit = rois[r].rec.groups_fit;
      if (rois[r].rec.empty) begin
        units++;
        continue;
      end
      for (int g = 0; g < (fit ? 1 : groups); g++) begin
        expect_act_q.push_back(window_load(layer, rois[r], fit, g, a_next_m));
        unit_of_load_q.push_back(units);
        a_next_m = !a_next_m;
        units++;
      end
    end

    units = 0;
    loaded = 0;
    a_unit = a_start;
    for (int r = first; r < rois.size(); r++) begin
      bit fit;
      bit empty;
      logic [AxiAddrW-1:0] group_out;
      logic [AxiAddrW-1:0] par;
      if (rois[r].rec.error) break;
      empty = rois[r].rec.empty;
      fit = rois[r].rec.groups_fit || empty;
      expect_compute_q.push_back(kb_roi_entry(rois[r].rec.affine));
      group_out = roi_out;
      par = layer.par_base;
      for (int g = 0; g < groups; g++) begin
        int first_row;
        if (!empty && (!fit || (g == 0))) begin
          a_unit = a_start ^ loaded[0];
          loaded++;
        end
        first_row = 0;
        while (first_row < rows) begin
          int n;
          bit last_tile;
          kb_compute_t c;
          kb_post_t p;
          kb_cmd_store_t s;
          n = (rows - first_row < tile_h) ? rows - first_row : tile_h;
          last_tile = (first_row + n == rows);

          expect_pof_q.push_back(par_load(par, p_next_m));

          c = '0;
          c.op = OpRoi;
          c.tile_w = 8'(layer.out_w);
          c.tile_h = 8'(n);
          c.blocks = 6'd1;
          c.in_w = layer.in_w;
          c.in_h = layer.in_h;
          c.window_x = PosW'(rois[r].x);
          c.window_y = PosW'(rois[r].y);
          c.window_w = HalfWidthW'(rois[r].w);
          c.window_h = HalfWidthW'(rois[r].h);
          c.half_width = HalfWidthW'(ceil_div(rois[r].w, 2));
          c.plane = fit ? PlaneW'(g * ceil_div(rois[r].h, 2) * ceil_div(rois[r].w, 2)) : '0;
          c.slice_first_group = fit ? '0 : GroupW'(g);
          c.line_base = layer.levels[0].line_base;
          c.line_row_stride = layer.levels[0].line_row_stride;
          c.line_group_stride = layer.levels[0].line_group_stride;
          c.first_group = GroupW'(g);
          c.group_odd = g[0];
          c.a_buffer = a_unit;
          c.a_unused = empty;
          c.a_last = !empty && last_tile && (!fit || (g == groups - 1));
          c.c_buffer = c_next_m;
          c.c_first = 1'b1;
          c.c_last = 1'b1;
          c.roi_restart = (first_row == 0);
          c.roi_samples_log2 = layer.roi_samples_log2;
          c.roi_width_bins = rois[r].rec.width_bins;
          expect_compute_q.push_back(c);
          unit_of_compute_q.push_back((empty || fit) ? units : units + g);

          p = '0;
          p.c_buffer = c_next_m;
          p.p_buffer = p_next_m;
          p.tile_w = 8'(layer.out_w);
          p.tile_h = 8'(n);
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
          s.desc_last = last_tile && (g == groups - 1) && (r == rois.size() - 1);
          s.store.box.base = group_out + AxiAddrW'(first_row) * AxiAddrW'(layer.out_row_stride);
          s.store.box.elem_bytes = 5'd16;
          s.store.box.elem_last_bytes = 5'd16;
          s.store.box.group_dim = 2'd2;
          s.store.box.count0 = 16'(layer.out_w);
          s.store.box.stride0 = layer.out_pixel_stride;
          s.store.box.count1 = 16'(n);
          s.store.box.stride1 = layer.out_row_stride;
          s.store.box.count2 = 16'd1;
          s.store.box.stride2 = layer.out_group_stride;
          s.store.box.count3 = 16'd1;
          expect_store_q.push_back(s);
          stores_expected++;

          p_next_m = !p_next_m;
          c_next_m = !c_next_m;
          first_row += n;
        end
        group_out += AxiAddrW'(layer.out_group_stride);
        if (g[0]) par += AxiAddrW'(256);
      end
      units += (empty || fit) ? 1 : groups;
      roi_out += AxiAddrW'(layer.ofs_pixel_stride);
    end
  endfunction

  function automatic string compute_diff(kb_compute_t got, kb_compute_t want);
    string text;
    text = "";
    if (got.plane != want.plane) text = {text, $sformatf(" plane %0d/%0d", got.plane, want.plane)};
    if (got.a_buffer != want.a_buffer) text = {text, $sformatf(" a_buffer %0d/%0d g %0d unused %0d win %0d", got.a_buffer, want.a_buffer, got.first_group, got.a_unused, got.window_w)};
    if (got.a_last != want.a_last) text = {text, " a_last"};
    if (got.a_unused != want.a_unused) text = {text, " a_unused"};
    if (got.c_buffer != want.c_buffer) text = {text, " c_buffer"};
    if (got.tile_h != want.tile_h) text = {text, " tile_h"};
    if (got.roi_restart != want.roi_restart) text = {text, " roi_restart"};
    if (got.first_group != want.first_group) text = {text, " first_group"};
    if (got.slice_first_group != want.slice_first_group) text = {text, " slice_first_group"};
    if (got.window_x != want.window_x || got.window_y != want.window_y
        || got.window_w != want.window_w || got.window_h != want.window_h
        || got.half_width != want.half_width) text = {text, " window"};
    if (got.roi_entry != want.roi_entry) text = {text, " roi_entry"};
    if (text == "") text = " other fields";
    return text;
  endfunction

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

  // The record fetch: records in ROI order after a random delay each, none past a failing one.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      record_valid <= 1'b0;
      record_wait <= 0;
      if (clear) records_q.delete();
    end else begin
      if (record_valid && record_ready) begin
        check(!record.error, "a failing record was taken");
        void'(records_q.pop_front());
        record_valid <= 1'b0;
        record_wait <= $urandom_range(0, RecordDelayMax);
      end else if (!record_valid && (records_q.size() != 0)) begin
        if (record_wait == 0) begin
          record_valid <= 1'b1;
          record <= records_q[0].rec;
        end else begin
          record_wait <= record_wait - 1;
        end
      end
    end
  end

  // The next unit's window LOAD reaches the scheduler before the first COMPUTE of a unit.
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (walk_load_valid[LoadAct] && walk_load_ready[LoadAct]) units_loaded <= units_loaded + 1;
      if (walk_compute_valid && walk_compute_ready && !walk_compute.roi_entry
          && (unit_of_compute_q.size() != 0)) begin
        int unit;
        int needed;
        unit = unit_of_compute_q.pop_front();
        needed = 0;
        foreach (unit_of_load_q[k]) if (unit_of_load_q[k] <= unit + 1) needed = k + 1;
        check(units_loaded >= needed, $sformatf(
              "COMPUTE of unit %0d before the window load of the next unit (%0d of %0d loads)",
              unit, units_loaded, needed));
      end
    end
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

      check(!load_valid[LoadWgt], "a weight load in an ROI layer");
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
        check(expect_pof_q.size() != 0, "a parameter load beyond the expected ones");
        if (expect_pof_q.size() != 0) begin
          e = expect_pof_q.pop_front();
          check(load[LoadPof] == e.load, $sformatf(
                "parameter load %p, expected %p", load[LoadPof], e.load));
        end
        complete(EvLoadPof, 0);
      end
      if (compute_valid && compute_ready) begin
        kb_compute_t e;
        check(expect_compute_q.size() != 0, "a COMPUTE beyond the expected ones");
        if (expect_compute_q.size() != 0) begin
          e = expect_compute_q.pop_front();
          // an empty window names no activation buffer
          if (e.a_unused) e.a_buffer = compute.a_buffer;
          check(compute == e, $sformatf("COMPUTE differs in %s", compute_diff(compute, e)));
        end
        if (!compute.roi_entry) begin
          if (compute.a_last) complete(EvAFree, int'(compute.a_buffer));
          complete(EvCReady, int'(compute.c_buffer));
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

  task automatic check_drained(string name);
    check(expect_act_q.size() == 0, $sformatf(
          "%s: %0d window loads missing", name, expect_act_q.size()));
    check(expect_pof_q.size() == 0, $sformatf(
          "%s: %0d parameter loads missing", name, expect_pof_q.size()));
    check(expect_compute_q.size() == 0, $sformatf(
          "%s: %0d COMPUTEs missing", name, expect_compute_q.size()));
    check(expect_post_q.size() == 0, $sformatf("%s: %0d POSTs missing", name, expect_post_q.size()
          ));
    check(expect_store_q.size() == 0, $sformatf(
          "%s: %0d STOREs missing", name, expect_store_q.size()));
    check(u_sched.u_board.a_state_q == {BufFree, BufFree}, $sformatf("%s: activation buffers not free", name
          ));
    check(u_sched.u_board.c_state_q == {BufFree, BufFree}, $sformatf("%s: accumulator buffers not free",
                                                             name));
  endtask

  // one layer to completion, its records after its start
  task automatic run_layer(kb_layer_t layer, roi_t rois[$], string name);
    expect_layer(layer, rois);
    foreach (rois[r]) begin
      records_q.push_back(rois[r]);
      if (rois[r].rec.error) break;
    end
    decode_valid <= 1'b1;
    decode_layer <= layer;
    do @(negedge clk); while (!(decode_valid && decode_ready));
    @(posedge clk);
    decode_valid <= 1'b0;
    do @(negedge clk); while (walk_busy || !sched_idle || (pending_total() != 0));
    @(posedge clk);
    check(status.head == RingIdxW'(layers_done + 1), $sformatf("%s: head %0d", name, status.head));
    check(!status.halted, $sformatf("%s: halted", name));
    layers_done++;
    check_drained(name);
  endtask

  // A layer whose record r fails: everything before ROI r completes, stores included, before
  // the error is raised with r, then the command processor clears and halts.
  task automatic run_failing_layer(kb_layer_t layer, roi_t rois[$], int failing, string name);
    int stores_before;
    stores_before = stores_done;
    stores_expected = 0;
    expect_layer(layer, rois);
    foreach (rois[r]) begin
      records_q.push_back(rois[r]);
      if (rois[r].rec.error) break;
    end
    decode_valid <= 1'b1;
    decode_layer <= layer;
    do @(negedge clk); while (!(decode_valid && decode_ready));
    @(posedge clk);
    decode_valid <= 1'b0;
    do @(negedge clk); while (!status.error_event);
    check(status.error_code == 8'(ErrRoiRecord), $sformatf(
          "%s: error code %02x", name, status.error_code));
    check(status.error_roi == RoiIdxW'(failing), $sformatf(
          "%s: error ROI %0d, expected %0d", name, status.error_roi, failing));
    check(stores_done - stores_before == stores_expected, $sformatf(
          "%s: %0d of %0d stores completed at the error", name, stores_done - stores_before,
          stores_expected));
    check(pending_total() == 0, $sformatf("%s: completions outstanding at the error", name));
    check_drained(name);
    do @(negedge clk); while (!status.halted);
    check(status.head == RingIdxW'(layers_done), $sformatf("%s: head %0d moved", name,
                                                           status.head));
    @(posedge clk);
    host_pulse <= '{ring_reset: 1'b0, abort_request: 1'b0, error_clear: 1'b1};
    @(posedge clk);
    host_pulse <= '0;
    do @(negedge clk); while (status.halted || walk_busy);
    @(posedge clk);
    // the clear restarts every alternation
    a_next_m = 1'b0;
    p_next_m = 1'b0;
    c_next_m = 1'b0;
  endtask

  always @(posedge clk) begin
    int emitted;
    emitted = stores_emitted;
    if (rst_n && walk_store_valid && walk_store_ready) emitted++;
    stores_emitted <= emitted;
    cut_request <= cut_armed && (emitted >= cut_after);
  end

  task automatic start_layer(kb_layer_t layer);
    decode_valid <= 1'b1;
    decode_layer <= layer;
    do @(negedge clk); while (!(decode_valid && decode_ready));
    @(posedge clk);
    decode_valid <= 1'b0;
  endtask

  // The switch clear after a cut returns the walker and the scheduler to their reset state, so
  // the testbench resets them once everything emitted has completed.
  task automatic settle_and_clear();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (walk_busy || (pending_total() != 0) || (|load_valid) || compute_valid || post_valid
          || store_valid)
        quiet = 0;
      else quiet++;
    end
    expect_act_q.delete();
    expect_pof_q.delete();
    expect_compute_q.delete();
    expect_post_q.delete();
    expect_store_q.delete();
    records_q.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    a_next_m = 1'b0;
    p_next_m = 1'b0;
    c_next_m = 1'b0;
  endtask

  // A layer cut once cut_stores STOREs are emitted stops after the ROI that holds that STORE
  // and is resumed at the next ROI, whose window it loads itself. The cut run emits a prefix of
  // each instruction class of the uncut layer and the resumed run the rest, with fresh
  // toggles. A failing record at or after the resumed ROI is reported with its own index.
  task automatic run_cut(kb_layer_t layer, roi_t rois[$], int cut_stores, int failing,
                         string name);
    kb_roi_resume_t position;
    int per_roi;
    int next_roi;
    int stores_before;
    bit cut_seen;
    per_roi = (int'(layer.roi_groups_last) + 1) * ceil_div(int'(layer.out_h), int'(layer.tile_h));
    next_roi = (cut_stores - 1) / per_roi + 1;
    expect_layer(layer, rois);
    foreach (rois[r]) begin
      records_q.push_back(rois[r]);
      if (rois[r].rec.error) break;
    end
    stores_before = stores_emitted;
    cut_after = stores_emitted + cut_stores;
    cut_armed = 1'b1;
    start_layer(layer);
    cut_seen = 1'b0;
    do begin
      @(negedge clk);
      if (u_walker.u_roi.roi_walk_cut_o) begin
        cut_seen = 1'b1;
        position = kb_roi_resume_t'(u_walker.u_roi.roi_walk_resume_o);
      end
    end while (walk_busy);
    cut_armed = 1'b0;
    check(cut_seen, $sformatf("%s: no cut", name));
    check(stores_emitted - stores_before == next_roi * per_roi, $sformatf(
          "%s: %0d tiles before the cut, expected %0d", name, stores_emitted - stores_before,
          next_roi * per_roi));
    check(int'(position.roi) == next_roi, $sformatf(
          "%s: resume at ROI %0d, expected %0d", name, position.roi, next_roi));
    $display("cmd_roi: %s: cut after %0d STOREs, resumed at ROI %0d", name,
             stores_emitted - stores_before, position.roi);
    settle_and_clear();

    stores_expected = 0;
    expect_layer(layer, rois, int'(position.roi));
    for (int r = int'(position.roi); r < rois.size(); r++) begin
      records_q.push_back(rois[r]);
      if (rois[r].rec.error) break;
    end
    resume_start = kb_resume_t'(position);
    start_layer(layer);
    @(negedge clk);
    resume_start = '0;
    if (failing >= 0) begin
      do @(negedge clk); while (!status.error_event);
      check(status.error_roi == RoiIdxW'(failing), $sformatf(
            "%s: error ROI %0d, expected %0d", name, status.error_roi, failing));
      do @(negedge clk); while (walk_busy || (pending_total() != 0));
    end else begin
      do @(negedge clk); while (walk_busy || !sched_idle || (pending_total() != 0));
    end
    @(posedge clk);
    check_drained(name);
    layers_done++;
  endtask

  initial begin
    int seed;
    int failed;
    kb_layer_t layer;
    roi_t rois[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    events = '0;
    presented_q = '0;
    host_pulse = '0;
    decode_valid = 1'b0;
    decode_layer = '0;
    record_valid = 1'b0;
    record = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    failed = 0;
    layers_done = 0;
    posts_taken = 0;
    stores_done = 0;
    stores_expected = 0;
    ready_percent = 70;
    a_next_m = 1'b0;
    p_next_m = 1'b0;
    c_next_m = 1'b0;
    cut_request = 1'b0;
    cut_armed = 1'b0;
    cut_after = 0;
    stores_emitted = 0;
    resume_start = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // all groups in one load: 4 groups, 5 bin rows in tiles of 2
    layer = roi_layer(4, 3, 7, 5, 2, 1, seed);
    rois = {
      roi_record(layer, 3, 4, 9, 6, 5, 1'b0, seed),
      roi_record(layer, 100, 20, 20, 7, 7, 1'b0, seed + 1),
      roi_record(layer, 0, 0, 1, 1, 0, 1'b0, seed + 2)
    };
    run_layer(layer, rois, "all groups in one load");

    // group by group: 16 groups of 100 words each exceed a buffer
    layer = roi_layer(16, 2, 4, 3, 3, 2, seed + 1);
    rois = {
      roi_record(layer, 10, 10, 40, 10, 4, 1'b0, seed),
      roi_record(layer, 0, 50, 33, 13, 2, 1'b0, seed + 1)
    };
    run_layer(layer, rois, "group by group");

    // empty windows and both kinds of window in one layer, one row a tile
    layer = roi_layer(8, 5, 3, 2, 1, 0, seed + 2);
    rois = {
      roi_record(layer, 0, 0, 0, 0, 3, 1'b0, seed),
      roi_record(layer, 5, 6, 60, 9, 1, 1'b0, seed + 1),
      roi_record(layer, 7, 2, 12, 4, 3, 1'b0, seed + 2),
      roi_record(layer, 0, 0, 0, 0, 2, 1'b0, seed + 3),
      roi_record(layer, 40, 30, 17, 21, 0, 1'b0, seed + 4)
    };
    run_layer(layer, rois, "empty windows and both kinds");

    // one group, a tile of all rows, back to back with the next layer
    ready_percent = 100;
    layer = roi_layer(1, 4, 128, 1, 1, 1, seed + 3);
    rois = {
      roi_record(layer, 1, 1, 2, 2, 128, 1'b0, seed),
      roi_record(layer, 2, 2, 3, 3, 64, 1'b0, seed + 1),
      roi_record(layer, 0, 0, 0, 0, 1, 1'b0, seed + 2),
      roi_record(layer, 3, 3, 4, 5, 127, 1'b0, seed + 3)
    };
    run_layer(layer, rois, "one group, one row");
    ready_percent = 70;

    // tile_h above out_h, so one tile holds every row
    layer = roi_layer(3, 2, 2, 5, 64, 2, seed + 7);
    rois = {
      roi_record(layer, 4, 4, 6, 6, 2, 1'b0, seed),
      roi_record(layer, 8, 1, 5, 9, 1, 1'b0, seed + 1)
    };
    run_layer(layer, rois, "one tile of all rows");

    // a failing record at ROI 0, then at ROI 2 with the ROIs before it in memory
    layer = roi_layer(2, 3, 5, 4, 3, 1, seed + 4);
    rois = {
      roi_record(layer, 0, 0, 0, 0, 0, 1'b1, seed),
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed + 1),
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed + 2)
    };
    run_failing_layer(layer, rois, 0, "record error at ROI 0");

    layer = roi_layer(4, 4, 6, 3, 2, 2, seed + 5);
    rois = {
      roi_record(layer, 9, 9, 30, 8, 6, 1'b0, seed),
      roi_record(layer, 3, 3, 80, 40, 4, 1'b0, seed + 1),
      roi_record(layer, 0, 0, 0, 0, 0, 1'b1, seed + 2),
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed + 3)
    };
    run_failing_layer(layer, rois, 2, "record error at ROI 2");

    // the ring runs again after the error is cleared
    layer = roi_layer(2, 2, 5, 4, 4, 0, seed + 6);
    rois = {
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed),
      roi_record(layer, 2, 5, 6, 3, 2, 1'b0, seed + 1)
    };
    run_layer(layer, rois, "after the error");

    // Cuts between ROIs, each resumed at the next ROI. The first cut is requested at the
    // ROI's first STORE, so the next ROI's window is not loaded ahead.
    layer = roi_layer(4, 4, 7, 5, 2, 1, seed + 8);
    rois = {
      roi_record(layer, 3, 4, 9, 6, 5, 1'b0, seed),
      roi_record(layer, 100, 20, 20, 7, 7, 1'b0, seed + 1),
      roi_record(layer, 0, 0, 1, 1, 0, 1'b0, seed + 2),
      roi_record(layer, 5, 5, 8, 8, 3, 1'b0, seed + 3)
    };
    run_cut(layer, rois, 13, -1, "cut after ROI 1, requested early");
    run_cut(layer, rois, 12, -1, "cut after ROI 0, requested late");

    layer = roi_layer(16, 3, 4, 3, 3, 2, seed + 9);
    rois = {
      roi_record(layer, 10, 10, 40, 10, 4, 1'b0, seed),
      roi_record(layer, 0, 50, 33, 13, 2, 1'b0, seed + 1),
      roi_record(layer, 2, 2, 30, 12, 1, 1'b0, seed + 2)
    };
    run_cut(layer, rois, 32, -1, "cut of group-by-group ROIs");

    layer = roi_layer(8, 4, 3, 2, 1, 0, seed + 10);
    rois = {
      roi_record(layer, 5, 6, 60, 9, 1, 1'b0, seed),
      roi_record(layer, 0, 0, 0, 0, 2, 1'b0, seed + 1),
      roi_record(layer, 7, 2, 12, 4, 3, 1'b0, seed + 2),
      roi_record(layer, 40, 30, 17, 21, 0, 1'b0, seed + 3)
    };
    run_cut(layer, rois, 1, -1, "cut before an empty ROI");
    run_cut(layer, rois, 20, -1, "cut after an empty ROI");

    // a record error after the resumed ROI reports its own index
    layer = roi_layer(2, 5, 5, 4, 3, 1, seed + 11);
    rois = {
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed),
      roi_record(layer, 2, 2, 5, 4, 3, 1'b0, seed + 1),
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed + 2),
      roi_record(layer, 0, 0, 0, 0, 0, 1'b1, seed + 3),
      roi_record(layer, 1, 1, 4, 4, 5, 1'b0, seed + 4)
    };
    run_cut(layer, rois, 4, 3, "record error after a resume");

    if (errors != 0) failed = 1;
    $display("cmd_roi: %0d layers, %0d checks, %0d wrong", layers_done, checks, errors);
    if (failed == 0) begin
      $display("PASS cmd_roi_walk");
    end else begin
      $display("FAIL cmd_roi_walk");
    end
    $display("cmd_roi: %0d passed, %0d failed", 1 - failed, failed);
    $finish;
  end

endmodule
