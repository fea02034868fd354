module tb_kb_cmd_cut;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 20_000_000;
  localparam int LayerCyclesMax = 400_000;
  localparam int SegmentsMax = 256;
  localparam int Trials = 6;

  // instruction kinds of the trace
  localparam int KindLoad = 0;
  localparam int KindCompute = 1;
  localparam int KindPost = 2;
  localparam int KindStore = 3;

  typedef struct {
    int            kind;
    int            load_class;
    kb_load_t      load;
    kb_compute_t   compute;
    kb_post_t      post;
    kb_cmd_store_t store;
  } item_t;

  typedef item_t trace_t[$];

  logic clk;
  logic rst_n;
  logic clear;

  // decoder
  logic desc_valid;
  kb_desc_t desc;
  logic desc_ready;
  logic table_valid;
  logic [AxiDataW-1:0] table_data;
  logic layer_valid;
  kb_layer_t layer;
  logic layer_ready;

  // walker, with engines that take instructions at random
  logic cut_request;
  kb_resume_t resume;
  logic walk_cut;
  kb_resume_t walk_resume;
  logic walk_start;
  logic walk_irq_en;
  logic walk_error;
  kb_err_e walk_error_code;
  logic walk_roi_error;
  logic [RoiIdxW-1:0] walk_roi_index;
  logic walk_roi_start;
  logic [RoiIdxW-1:0] walk_roi_start_index;
  logic walk_roi_ready;
  logic [LoadClasses-1:0] walk_load_valid;
  kb_load_t walk_load;
  logic walk_load_first;
  logic walk_load_last;
  logic [LoadClasses-1:0] load_ready;
  logic walk_compute_valid;
  kb_compute_t walk_compute;
  logic compute_ready;
  logic walk_post_valid;
  kb_post_t walk_post;
  logic post_ready;
  logic walk_store_valid;
  kb_cmd_store_t walk_store;
  logic store_ready;
  logic walk_busy;
  int ready_percent;

  item_t trace[$];
  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;
  int cuts_total;

  kb_cmd_decode u_decode (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .fetch_decode_valid_i      (desc_valid),
      .fetch_decode_desc_i       (desc),
      .decode_fetch_ready_o      (desc_ready),
      .fetch_decode_table_valid_i(table_valid),
      .fetch_decode_table_data_i (table_data),
      .decode_walk_valid_o       (layer_valid),
      .decode_walk_layer_o       (layer),
      .walk_decode_ready_i       (layer_ready)
  );

  kb_cmd_walker u_walker (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .client_walk_enable_i      (1'b1),
      .client_walk_cut_i         (cut_request),
      .client_walk_resume_i      (resume),
      .walk_client_cut_o         (walk_cut),
      .walk_client_resume_o      (walk_resume),
      .decode_walk_valid_i       (layer_valid),
      .decode_walk_layer_i       (layer),
      .walk_decode_ready_o       (layer_ready),
      .sched_walk_run_i          (1'b1),
      .sched_walk_idle_i         (1'b1),
      .sched_walk_room_i         (1'b1),
      .sched_walk_o_post_queued_i(1'b0),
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
      .sched_walk_load_ready_i   (load_ready),
      .walk_sched_compute_valid_o(walk_compute_valid),
      .walk_sched_compute_o      (walk_compute),
      .sched_walk_compute_ready_i(compute_ready),
      .walk_sched_post_valid_o   (walk_post_valid),
      .walk_sched_post_o         (walk_post),
      .sched_walk_post_ready_i   (post_ready),
      .walk_sched_store_valid_o  (walk_store_valid),
      .walk_sched_store_o        (walk_store),
      .sched_walk_store_ready_i  (store_ready),
      .walk_busy_o               (walk_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

  // engine backpressure
  always @(negedge clk) begin
    for (int c = 0; c < LoadClasses; c++) begin
      load_ready[c] <= ($urandom_range(99) < ready_percent);
    end
    compute_ready <= ($urandom_range(99) < ready_percent);
    post_ready <= ($urandom_range(99) < ready_percent);
    store_ready <= ($urandom_range(99) < ready_percent);
  end

  // every instruction the engines take, in order
  always @(posedge clk) begin
    item_t item;
    cycle <= cycle + 1;
    item = '{default: '0};
    if ((walk_load_valid & load_ready) != '0) begin
      item.kind = KindLoad;
      item.load_class = (walk_load_valid == 3'(1 << LoadWgt)) ? int'(LoadWgt)
          : (walk_load_valid == 3'(1 << LoadAct)) ? int'(LoadAct) : int'(LoadPof);
      item.load = walk_load;
      trace.push_back(item);
    end
    if (walk_compute_valid && compute_ready) begin
      item.kind = KindCompute;
      item.compute = walk_compute;
      trace.push_back(item);
    end
    if (walk_post_valid && post_ready) begin
      item.kind = KindPost;
      item.post = walk_post;
      trace.push_back(item);
    end
    if (walk_store_valid && store_ready) begin
      item.kind  = KindStore;
      item.store = walk_store;
      trace.push_back(item);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("cmd_cut: ERROR cycle %0d: %s", cycle, what);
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

  // Buffer tokens start afresh after the clear, so they are left out of the comparison.
  function automatic item_t without_tokens(item_t item);
    item_t out;
    out = item;
    out.load.map.buffer = 1'b0;
    out.compute.a_buffer = 1'b0;
    out.compute.w_buffer = 1'b0;
    out.compute.c_buffer = 1'b0;
    out.post.c_buffer = 1'b0;
    out.post.p_buffer = 1'b0;
    return out;
  endfunction

  // Runs the layer once from the given position, with the cut requested from cut_after cycles
  // after the start on, and returns the instructions taken and whether and where it was cut.
  // The run begins with the clear that a switch ends with.
  task automatic run_segment(kb_desc_t d, logic [AxiDataW-1:0] codebook, kb_resume_t from,
                             int cut_after, output trace_t out, output bit was_cut,
                             output kb_resume_t position, output int walked);
    int waited;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    trace.delete();
    resume = from;
    desc = d;
    desc_valid = 1'b1;
    do @(posedge clk); while (!desc_ready);
    @(negedge clk);
    desc_valid = 1'b0;
    if (d.ctrl.codebook != CodebookPlain) begin
      repeat ($urandom_range(1, 20)) @(negedge clk);
      table_data  = codebook;
      table_valid = 1'b1;
      @(negedge clk);
      table_valid = 1'b0;
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!walk_start && !walk_error && (waited < LayerCyclesMax));
    check(walk_start, $sformatf("layer refused with 0x%02h", walk_error_code));
    was_cut  = 1'b0;
    position = '0;
    waited   = 0;
    do begin
      @(negedge clk);
      cut_request = (waited >= cut_after);
      @(posedge clk);
      waited++;
      if (walk_cut) begin
        check(!was_cut, "second cut pulse");
        was_cut  = 1'b1;
        position = walk_resume;
        @(negedge clk);
        cut_request = 1'b0;
        check(!walk_busy, "walker busy after its cut");
      end
    end while (walk_busy && (waited < LayerCyclesMax));
    check(!walk_busy, "layer did not end");
    @(negedge clk);
    cut_request = 1'b0;
    repeat (4) @(negedge clk);
    check(
        !walk_busy && (walk_load_valid == '0) && !walk_compute_valid && !walk_post_valid
          && !walk_store_valid,
        "instruction after the layer's end or cut");
    out = trace;
    walked = waited;
  endtask

  // a legal convolution, 32 to 64 channels, 3 x 3, on a 20 x 12 output in tiles of 8 x 8, so that
  // the last column and row of tiles are clipped
  function automatic kb_desc_t conv_desc();
    kb_desc_t d;
    d = '0;
    d.ctrl.opcode = OpConv;
    d.geom.kernel_h = 3'd3;
    d.geom.kernel_w = 3'd3;
    d.geom.stride_h = 2'd1;
    d.geom.stride_w = 2'd1;
    d.geom.dil_h = 3'd1;
    d.geom.dil_w = 3'd1;
    d.geom.pad_top = 5'd1;
    d.geom.pad_left = 5'd1;
    d.in_size.lo = 20;
    d.in_size.hi = 12;
    d.channels.lo = 32;
    d.channels.hi = 64;
    d.out_size.lo = 20;
    d.out_size.hi = 12;
    d.tile.tile_w = 8'd8;
    d.tile.tile_h = 8'd8;
    d.clip.clip_min = 8'h80;
    d.clip.clip_max = 8'h7f;
    d.in_base_lo = 32'h0001_0000;
    d.in_pixel_stride = 32'd16;
    d.in_row_stride = 32'd512;
    d.in_group_stride = 32'd8192;
    d.out_base_lo = 32'hffff_0000;
    d.out_pixel_stride = 32'd16;
    d.out_row_stride = 32'd512;
    d.out_group_stride = 32'd8192;
    d.wgt_base_lo = 32'h0003_0000;
    d.par_base_lo = 32'h0004_0000;
    d.ofs_wgt_base_lo = 32'h0005_0000;
    d.ofs_par_base_lo = 32'h0006_0000;
    d.ofs_base_lo = 32'hfff7_0000;
    d.ofs_pixel_stride = 32'd96;
    d.ofs_row_stride = 32'd2048;
    return d;
  endfunction

  function automatic kb_desc_t layer_desc(int shape);
    kb_desc_t d;
    d = conv_desc();
    unique case (shape)
      // INT4 weights, several chunks, 128 to 32 channels, stride 2
      1: begin
        d.ctrl.wgt_int4 = 1'b1;
        d.geom.stride_h = 2'd2;
        d.geom.stride_w = 2'd2;
        d.in_size.lo = 40;
        d.in_size.hi = 24;
        d.channels.lo = 128;
        d.channels.hi = 32;
      end
      2: begin
        d.ctrl.opcode = OpDwConv;
        d.channels.lo = 64;
        d.channels.hi = 64;
      end
      3: begin
        d.ctrl.opcode = OpMatmul;
        d.geom = '0;
        d.geom.kernel_h = 3'd1;
        d.geom.kernel_w = 3'd1;
        d.geom.stride_h = 2'd1;
        d.geom.stride_w = 2'd1;
        d.geom.dil_h = 3'd1;
        d.geom.dil_w = 3'd1;
        d.in_size.lo = 72;
        d.in_size.hi = 1;
        d.out_size.lo = 72;
        d.out_size.hi = 1;
        d.tile.tile_w = 8'd16;
        d.tile.tile_h = 8'd1;
        d.channels.lo = 512;
        d.channels.hi = 64;
        d.in_row_stride = 32'd65536;
        d.in_group_stride = 32'd16;
        d.in_pixel_stride = 32'd512;
      end
      // deformable with fused offsets, two offset groups
      4: begin
        d.ctrl.opcode = OpDeform;
        d.ctrl.mask_en = 1'b1;
        d.ctrl.offset_groups_log2 = 2'd1;
        d.geom.margin = 4'd2;
        d.tile.tile_w = 8'd8;
        d.tile.tile_h = 8'd4;
      end
      // deformable with offsets from memory, output groups in pairs and one alone
      5: begin
        d.ctrl.opcode = OpDeform;
        d.ctrl.offset_src_mem = 1'b1;
        d.geom.margin = 4'd2;
        d.channels.hi = 96;
      end
      // offsets as the output, two offset groups
      6: begin
        d.ctrl.out_offsets = 1'b1;
        d.ctrl.offset_groups_log2 = 2'd1;
        d.channels.hi = 54;
        d.out_pixel_stride = 32'd96;
        d.out_row_stride = 32'd2048;
      end
      // 4-bit codebook indices
      7: begin
        d.ctrl.codebook = CodebookIndex4;
        d.codebook_base_lo = 32'h0008_0000;
      end
      default: ;
    endcase
    return d;
  endfunction

  // The instructions of every segment of a cut layer, less each resumed segment's codebook
  // entry, must be the uncut layer's, and each segment must store at least one tile.
  task automatic test_shape(string name, int shape);
    int errors_before;
    kb_desc_t d;
    logic [AxiDataW-1:0] codebook;
    trace_t whole;
    kb_resume_t none;
    bit was_cut;
    int whole_cycles;
    errors_before = errors;
    d = layer_desc(shape);
    codebook = {$urandom(), $urandom(), $urandom(), $urandom()};
    run_segment(d, codebook, '0, LayerCyclesMax, whole, was_cut, none, whole_cycles);
    check(!was_cut, $sformatf("%s: cut without a request", name));
    $display("cmd_cut: %s: %0d instructions in %0d cycles uncut", name, whole.size(), whole_cycles);
    for (int trial = 0; trial < Trials; trial++) begin
      trace_t joined;
      kb_resume_t from;
      int segments;
      int limit;
      joined.delete();
      from = '0;
      segments = 0;
      // trial 0 cuts at every boundary, the others at random points
      limit = (trial == 0) ? 0 : whole_cycles;
      do begin
        trace_t part;
        kb_resume_t position;
        int stores;
        int computes;
        int walked;
        run_segment(d, codebook, from, $urandom_range(limit), part, was_cut, position, walked);
        stores   = 0;
        computes = 0;
        foreach (part[n]) begin
          if (part[n].kind == KindStore) begin
            stores++;
          end
          if ((part[n].kind == KindCompute) && part[n].compute.codebook_entry) begin
            check((segments == 0) || (computes == 0), $sformatf(
                  "%s: codebook entry after a COMPUTE of a resumed run", name));
            if (segments != 0) begin
              continue;
            end
          end
          if (part[n].kind == KindCompute) begin
            computes++;
          end
          joined.push_back(part[n]);
        end
        check(stores > 0, $sformatf("%s: segment %0d stored nothing", name, segments));
        if (segments != 0) begin
          foreach (part[n]) begin
            if ((part[n].kind == KindLoad) && (part[n].load_class != int'(LoadPof))) begin
              check(part[n].load.map.buffer == 1'b0, $sformatf(
                    "%s: first load of a resumed run in buffer 1", name));
              break;
            end
          end
        end
        if (was_cut) begin
          cuts_total++;
          check(position != '0, $sformatf("%s: cut at the first tile", name));
        end
        from = position;
        segments++;
      end while (was_cut && (segments < SegmentsMax));
      check(!was_cut, $sformatf("%s: no end after %0d segments", name, segments));
      check(joined.size() == whole.size(), $sformatf(
            "%s, trial %0d: %0d instructions in %0d segments against %0d uncut",
            name,
            trial,
            joined.size(),
            segments,
            whole.size()
            ));
      foreach (whole[n]) begin
        if (n >= joined.size()) begin
          break;
        end
        if (without_tokens(joined[n]) != without_tokens(whole[n])) begin
          check(1'b0, $sformatf(
                "%s, trial %0d: instruction %0d of kind %0d, expected kind %0d",
                name,
                trial,
                n,
                joined[n].kind,
                whole[n].kind
                ));
          break;
        end
      end
      $display("cmd_cut: %s, trial %0d: %0d segments, %0d instructions", name, trial, segments,
               joined.size());
    end
    finish_test(name, errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    table_valid = 1'b0;
    table_data = '0;
    cut_request = 1'b0;
    resume = '0;
    ready_percent = 70;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    cuts_total = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_shape("cut_conv", 0);
    test_shape("cut_conv_int4", 1);
    test_shape("cut_depthwise", 2);
    test_shape("cut_matmul", 3);
    test_shape("cut_deform_fused", 4);
    test_shape("cut_deform_memory", 5);
    test_shape("cut_offset_output", 6);
    test_shape("cut_codebook", 7);

    $display("cmd_cut: %0d cuts, %0d checks, %0d wrong", cuts_total, checks, errors);
    $display("cmd_cut: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
