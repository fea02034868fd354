module tb_kb_cmd_codebook;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int LayerCyclesMax = 200_000;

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

  // decoder
  logic desc_valid;
  kb_desc_t desc;
  logic desc_ready;
  logic table_valid;
  logic [AxiDataW-1:0] table_data;
  logic layer_valid;
  kb_layer_t layer;
  logic layer_ready;

  // walker, every engine always ready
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
  logic walk_compute_valid;
  kb_compute_t walk_compute;
  logic walk_post_valid;
  kb_post_t walk_post;
  logic walk_store_valid;
  kb_cmd_store_t walk_store;
  logic walk_busy;

  item_t trace[$];
  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;

  kb_cmd_decode u_decode (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (1'b0),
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
      .cmd_all_clear_i           (1'b0),
      .client_walk_enable_i      (1'b1),
      .client_walk_cut_i         (1'b0),
      .client_walk_resume_i      ('0),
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
      .sched_walk_load_ready_i   ('1),
      .walk_sched_compute_valid_o(walk_compute_valid),
      .walk_sched_compute_o      (walk_compute),
      .sched_walk_compute_ready_i(1'b1),
      .walk_sched_post_valid_o   (walk_post_valid),
      .walk_sched_post_o         (walk_post),
      .sched_walk_post_ready_i   (1'b1),
      .walk_sched_store_valid_o  (walk_store_valid),
      .walk_sched_store_o        (walk_store),
      .sched_walk_store_ready_i  (1'b1),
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

  // every instruction the walker hands on, in order
  always @(posedge clk) begin
    item_t item;
    cycle <= cycle + 1;
    item = '{default: '0};
    if (walk_load_valid != '0) begin
      item.kind = KindLoad;
      item.load_class = (walk_load_valid == 3'(1 << LoadWgt)) ? int'(LoadWgt)
          : (walk_load_valid == 3'(1 << LoadAct)) ? int'(LoadAct) : int'(LoadPof);
      item.load = walk_load;
      trace.push_back(item);
    end
    if (walk_compute_valid) begin
      item.kind = KindCompute;
      item.compute = walk_compute;
      trace.push_back(item);
    end
    if (walk_post_valid) begin
      item.kind = KindPost;
      item.post = walk_post;
      trace.push_back(item);
    end
    if (walk_store_valid) begin
      item.kind  = KindStore;
      item.store = walk_store;
      trace.push_back(item);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("cmd_codebook: ERROR cycle %0d: %s", cycle, what);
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

  // Runs one layer through the decoder and the walker from reset, so that every run starts
  // with the same buffers, answering its codebook read, and returns the instructions it
  // produced.
  task automatic run_layer(kb_desc_t d, logic [AxiDataW-1:0] codebook, output trace_t out);
    int waited;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    trace.delete();
    desc = d;
    desc_valid = 1'b1;
    do @(posedge clk); while (!desc_ready);
    @(negedge clk);
    desc_valid = 1'b0;
    if (d.ctrl.codebook != CodebookPlain) begin
      repeat ($urandom_range(1, 50)) @(negedge clk);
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
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (walk_busy && (waited < LayerCyclesMax));
    check(!walk_busy, "layer did not end");
    @(negedge clk);
    out = trace;
  endtask

  // a legal convolution, 32 to 64 channels, 3 x 3 on a 16 x 16 map in tiles of 8 x 8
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
    d.in_size.lo = 16;
    d.in_size.hi = 16;
    d.channels.lo = 32;
    d.channels.hi = 64;
    d.out_size.lo = 16;
    d.out_size.hi = 16;
    d.tile.tile_w = 8'd8;
    d.tile.tile_h = 8'd8;
    d.clip.clip_min = 8'h80;
    d.clip.clip_max = 8'h7f;
    d.in_base_lo = 32'h0001_0000;
    d.in_pixel_stride = 32'd16;
    d.in_row_stride = 32'd256;
    d.in_group_stride = 32'd4096;
    d.out_base_lo = 32'h0002_0000;
    d.out_pixel_stride = 32'd16;
    d.out_row_stride = 32'd256;
    d.out_group_stride = 32'd4096;
    d.wgt_base_lo = 32'h0003_0000;
    d.par_base_lo = 32'h0004_0000;
    d.ofs_wgt_base_lo = 32'h0005_0000;
    d.ofs_par_base_lo = 32'h0006_0000;
    d.ofs_base_lo = 32'h0007_0000;
    d.ofs_pixel_stride = 32'd48;
    d.ofs_row_stride = 32'd768;
    return d;
  endfunction

  function automatic kb_desc_t layer_desc(int shape);
    kb_desc_t d;
    d = conv_desc();
    unique case (shape)
      // several chunks: 8 input groups x 9 taps in chunks of 24
      1: begin
        d.channels.lo = 128;
        d.channels.hi = 32;
        d.in_size.lo  = 8;
        d.in_size.hi  = 8;
        d.out_size.lo = 8;
        d.out_size.hi = 8;
      end
      // kernel 5, stride 2, dilation 2, three input groups
      2: begin
        d.geom.kernel_h = 3'd5;
        d.geom.kernel_w = 3'd5;
        d.geom.stride_h = 2'd2;
        d.geom.stride_w = 2'd2;
        d.geom.dil_h = 3'd2;
        d.geom.dil_w = 3'd2;
        d.geom.pad_top = 5'd4;
        d.geom.pad_left = 5'd4;
        d.channels.lo = 48;
        d.channels.hi = 40;
        d.out_size.lo = 8;
        d.out_size.hi = 8;
      end
      3: begin
        d.ctrl.opcode = OpDwConv;
        d.channels.lo = 64;
        d.channels.hi = 64;
      end
      // depthwise 5 x 5, the first group of two chunks and an odd last group
      4: begin
        d.ctrl.opcode   = OpDwConv;
        d.geom.kernel_h = 3'd5;
        d.geom.kernel_w = 3'd5;
        d.geom.pad_top  = 5'd2;
        d.geom.pad_left = 5'd2;
        d.channels.lo   = 48;
        d.channels.hi   = 48;
      end
      5: begin
        d.ctrl.opcode = OpMatmul;
        d.geom = '0;
        d.geom.kernel_h = 3'd1;
        d.geom.kernel_w = 3'd1;
        d.geom.stride_h = 2'd1;
        d.geom.stride_w = 2'd1;
        d.geom.dil_h = 3'd1;
        d.geom.dil_w = 3'd1;
        d.in_size.lo = 16;
        d.in_size.hi = 1;
        d.out_size.lo = 16;
        d.out_size.hi = 1;
        d.tile.tile_w = 8'd16;
        d.tile.tile_h = 8'd1;
        d.channels.lo = 512;
        d.channels.hi = 64;
        d.in_row_stride = 32'd8192;
        d.in_group_stride = 32'd16;
        d.in_pixel_stride = 32'd512;
      end
      // deformable with fused offsets, two offset groups
      6: begin
        d.ctrl.opcode = OpDeform;
        d.ctrl.mask_en = 1'b1;
        d.ctrl.offset_groups_log2 = 2'd1;
        d.geom.margin = 4'd2;
        d.tile.tile_w = 8'd8;
        d.tile.tile_h = 8'd4;
      end
      // deformable with offsets from memory, output groups in pairs and one alone
      7: begin
        d.ctrl.opcode = OpDeform;
        d.ctrl.offset_src_mem = 1'b1;
        d.geom.margin = 4'd2;
        d.channels.hi = 96;
        d.tile.tile_w = 8'd8;
        d.tile.tile_h = 8'd8;
      end
      default: ;
    endcase
    return d;
  endfunction

  // The codebook run must be the plain run with the weight blocks narrowed, the codebook entry
  // ahead of the first COMPUTE and the width in every COMPUTE that reads the layer's own
  // weights. A depthwise chunk of n elements of E bytes from address A loads the 16-byte units
  // that hold them, ceil((A mod 16 + n x E) / 16) from A with bits 3:0 cleared, and its COMPUTE
  // names the first element's position A mod 32 / E in its 32-byte window.
  task automatic compare(string name, kb_desc_t d, trace_t plain, trace_t coded, int field,
                         logic [AxiDataW-1:0] codebook);
    int index;
    int entries;
    bit compute_seen;
    int position;
    logic [AxiAddrW-1:0] wgt_base;
    wgt_base = {d.wgt_base_hi.hi, d.wgt_base_lo};
    check(coded.size() == plain.size() + 1, $sformatf(
          "%s: %0d instructions against %0d plain", name, coded.size(), plain.size()));
    index = 0;
    entries = 0;
    compute_seen = 1'b0;
    position = 0;
    foreach (coded[n]) begin
      item_t item;
      item_t want;
      item = coded[n];
      if ((item.kind == KindCompute) && item.compute.codebook_entry) begin
        entries++;
        check(item.compute == kb_codebook_entry(kb_codebook_t'(codebook)), $sformatf(
              "%s: codebook entry", name));
        check((index < plain.size()) && (plain[index].kind == KindCompute) && !compute_seen,
              $sformatf("%s: entry not at the first COMPUTE", name));
        continue;
      end
      if (index >= plain.size()) begin
        break;
      end
      want = plain[index];
      index++;
      if (want.kind == KindCompute) begin
        compute_seen = 1'b1;
      end
      if ((want.kind == KindLoad) && (want.load_class == int'(LoadWgt))
          && (want.load.box.base >= wgt_base) && (want.load.box.base < wgt_base + 40'h1_0000)) begin
        logic [AxiAddrW-1:0] offset;
        logic [AxiAddrW-1:0] first;
        logic [AxiAddrW-1:0] plain_base;
        int element;
        plain_base = want.load.box.base;
        offset = want.load.box.base - wgt_base;
        want.load.box.base = wgt_base + (offset >> field);
        if (d.ctrl.opcode == OpDwConv) begin
          check(want.load.box.elem_bytes == 5'd16, $sformatf(
                "%s: plain depthwise LOAD of %0d-byte elements", name, want.load.box.elem_bytes));
          check(want.load.map.word_base == 11'(plain_base[4]), $sformatf(
                "%s: plain depthwise LOAD at word base %0d", name, want.load.map.word_base));
          element = 16 >> field;
          first = want.load.box.base;
          position = int'(first[4:0]) / element;
          want.load.box.base = first & ~AxiAddrW'(15);
          want.load.box.count0 = 16'((int'(first[3:0]) + int'(want.load.box.count0) * element
                                      + 15) / 16);
          want.load.map.word_base = 11'(first[4]);
        end else begin
          want.load.box.count0 = want.load.box.count0 >> field;
          want.load.box.stride1 = want.load.box.stride1 >> field;
          want.load.map.word_stride1 = want.load.map.word_stride1 >> field;
        end
      end
      if ((want.kind == KindCompute) && !((want.compute.op == OpDeform)
          && !want.compute.deform_phase)) begin
        want.compute.codebook = kb_codebook_e'(field);
      end
      if ((want.kind == KindCompute) && (want.compute.op == OpDwConv)) begin
        check(want.compute.dw_position == DwPositionW'(want.compute.group_odd), $sformatf(
              "%s: plain depthwise COMPUTE at position %0d", name, want.compute.dw_position));
        want.compute.dw_position = DwPositionW'(position);
      end
      check(item.kind == want.kind, $sformatf(
            "%s: instruction %0d of kind %0d, expected %0d", name, n, item.kind, want.kind));
      if (item.kind == want.kind) begin
        unique case (item.kind)
          KindLoad: begin
            check((item.load_class == want.load_class) && (item.load == want.load), $sformatf(
                  "%s: LOAD %0d (%0d, 0x%0h, %0d x %0d), expected (%0d, 0x%0h, %0d x %0d)",
                  name,
                  n,
                  item.load_class,
                  item.load.box.base,
                  item.load.box.count0,
                  item.load.box.elem_bytes,
                  want.load_class,
                  want.load.box.base,
                  want.load.box.count0,
                  want.load.box.elem_bytes
                  ));
          end
          KindCompute: begin
            check(item.compute == want.compute, $sformatf(
                  "%s: COMPUTE %0d width %0d at %0d, expected %0d at %0d",
                  name,
                  n,
                  item.compute.codebook,
                  item.compute.dw_position,
                  want.compute.codebook,
                  want.compute.dw_position
                  ));
          end
          KindPost: check(item.post == want.post, $sformatf("%s: POST %0d", name, n));
          default:  check(item.store == want.store, $sformatf("%s: STORE %0d", name, n));
        endcase
      end
    end
    check(entries == 1, $sformatf("%s: %0d codebook entries", name, entries));
  endtask

  task automatic test_shape(string name, int shape);
    int errors_before;
    kb_desc_t d;
    trace_t plain;
    errors_before = errors;
    d = layer_desc(shape);
    run_layer(d, '0, plain);
    foreach (plain[n]) begin
      check(
          !((plain[n].kind == KindCompute) && (plain[n].compute.codebook_entry
            || (plain[n].compute.codebook != CodebookPlain))),
          $sformatf("%s: plain COMPUTE %0d with a codebook", name, n));
    end
    for (int field = 1; field <= 2; field++) begin
      kb_desc_t coded_desc;
      trace_t coded;
      logic [AxiDataW-1:0] codebook;
      coded_desc = d;
      coded_desc.ctrl.codebook = kb_codebook_e'(field);
      coded_desc.codebook_base_lo = $urandom() & 32'hffff_fff0;
      coded_desc.codebook_base_hi.hi = 8'($urandom());
      codebook = {$urandom(), $urandom(), $urandom(), $urandom()};
      run_layer(coded_desc, codebook, coded);
      compare($sformatf("%s, width %0d", name, field), d, plain, coded, field, codebook);
    end
    finish_test(name, errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    table_valid = 1'b0;
    table_data = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_shape("codebook_conv", 0);
    test_shape("codebook_conv_chunks", 1);
    test_shape("codebook_conv_kernel5", 2);
    test_shape("codebook_depthwise3", 3);
    test_shape("codebook_depthwise5", 4);
    test_shape("codebook_matmul", 5);
    test_shape("codebook_deform_fused", 6);
    test_shape("codebook_deform_memory", 7);

    $display("cmd_codebook: %0d checks, %0d wrong", checks, errors);
    $display("cmd_codebook: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
