module tb_kb_cmd_decode;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int LayerWaitCycles = 2_000;
  localparam int HoldCycles = 300;

  logic clk;
  logic rst_n;
  logic desc_valid;
  kb_desc_t desc;
  logic desc_ready;
  logic layer_valid;
  kb_layer_t layer;
  logic layer_ready;
  logic table_valid;
  logic [AxiDataW-1:0] table_data;
  logic [AxiDataW-1:0] codebook_data;
  int codebook_reads;

  // descriptors handed over while a test follows the handshake, in order
  bit watch_handover;
  kb_desc_t handed[$];
  logic [AxiDataW-1:0] answered_codebook;

  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;

  kb_cmd_decode u_dut (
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

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  always @(posedge clk) begin
    if (watch_handover && desc_valid && desc_ready) begin
      handed.push_back(desc);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("cmd_decode: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // shape of an ROI-alignment layer
  typedef struct {
    int map_w;
    int map_h;
    int channels;
    int out_w;
    int out_h;
    int tile_h;
    int samples_log2;
    int rois;
  } shape_t;

  function automatic shape_t random_shape();
    shape_t s;
    s.map_w = $urandom_range(1, 4095);
    s.map_h = $urandom_range(1, 4095);
    s.channels = 16 * $urandom_range(1, 16);
    s.out_w = $urandom_range(1, 128);
    s.out_h = $urandom_range(1, 32);
    s.tile_h = $urandom_range(1, 128 / s.out_w);
    s.samples_log2 = $urandom_range(0, 2);
    s.rois = $urandom_range(1, 1024);
    return s;
  endfunction

  // a legal ROI-alignment descriptor, every field as the ROI descriptor table asks
  function automatic kb_desc_t roi_desc(shape_t s);
    kb_desc_t d;
    kb_desc_roi_t roi;
    d = '0;
    d.ctrl.opcode = OpRoi;
    d.ctrl.irq_en = 1'($urandom_range(0, 1));
    d.ctrl.fence = 1'($urandom_range(0, 1));
    d.ctrl.relu = 1'($urandom_range(0, 1));
    d.in_size.lo = DimW'(s.map_w);
    d.in_size.hi = DimW'(s.map_h);
    d.channels.lo = DimW'(s.channels);
    d.channels.hi = DimW'(s.channels);
    d.out_size.lo = DimW'(s.out_w);
    d.out_size.hi = DimW'(s.out_h);
    d.tile.tile_h = 8'(s.tile_h);
    d.tile.out_zero_point = 8'($urandom());
    d.clip.clip_min = 8'h80;
    d.clip.clip_max = 8'h7f;
    roi = '0;
    roi.samples_log2 = 2'(s.samples_log2);
    roi.rois = RoiCountW'(s.rois);
    d.attn = kb_desc_attn_t'(roi);
    d.in_base_lo = ($urandom() & 32'hffff_fff0);
    d.in_base_hi.hi = 8'($urandom());
    d.in_pixel_stride = 32'd16;
    d.in_row_stride = ($urandom() & 32'hffff_fff0);
    d.in_group_stride = ($urandom() & 32'hffff_fff0);
    d.out_base_lo = $urandom();
    d.out_base_hi.hi = 8'($urandom());
    d.out_pixel_stride = $urandom_range(16, 4096);
    d.out_row_stride = $urandom_range(16, 1 << 20);
    d.out_group_stride = 32'd16;
    d.par_base_lo = ($urandom() & 32'hffff_fff0);
    d.ofs_base_lo = ($urandom() & 32'hffff_ffe0);
    d.ofs_base_hi.hi = 8'($urandom());
    d.ofs_pixel_stride = $urandom();
    return d;
  endfunction

  // The fetch unit reads a codebook for a weighted mode with field 1 or 2, before any rule.
  function automatic bit reads_codebook(kb_desc_t d);
    return (d.ctrl.opcode inside {OpConv, OpDwConv, OpDeform, OpMatmul})
        && (d.ctrl.codebook inside {CodebookIndex4, CodebookIndex2});
  endfunction

  // Decodes one descriptor, answers its codebook read after a random delay, and returns the
  // layer as the walker would take it.
  task automatic decode(kb_desc_t d, output kb_layer_t out);
    @(negedge clk);
    desc = d;
    desc_valid = 1'b1;
    do @(posedge clk); while (!desc_ready);
    @(negedge clk);
    desc_valid = 1'b0;
    codebook_data = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (reads_codebook(d)) begin
      repeat ($urandom_range(
          1, 300
      )) begin
        @(negedge clk);
        check(!layer_valid, "layer offered before its codebook arrived");
      end
      table_data  = codebook_data;
      table_valid = 1'b1;
      @(negedge clk);
      table_valid = 1'b0;
      table_data  = '0;
      codebook_reads++;
    end
    // an attention layer's level table, all zero
    if (d.ctrl.opcode == OpAttn) begin
      for (int b = 0; b < LevelTableBeats; b++) begin
        @(negedge clk);
        table_valid = 1'b1;
      end
      @(negedge clk);
      table_valid = 1'b0;
    end
    do @(posedge clk); while (!layer_valid);
    out = layer;
    @(negedge clk);
    layer_ready = 1'b1;
    @(negedge clk);
    layer_ready = 1'b0;
  endtask

  task automatic expect_code(string name, kb_desc_t d, kb_err_e code);
    kb_layer_t l;
    decode(d, l);
    check(l.error == code, $sformatf("%s: code 0x%02h, expected 0x%02h", name, l.error, code));
  endtask

  function automatic void set_roi_word(ref kb_desc_t d, input int samples_log2, input int rois);
    kb_desc_roi_t roi;
    roi = kb_desc_roi_t'(d.attn);
    roi.samples_log2 = 2'(samples_log2);
    roi.rois = RoiCountW'(rois);
    d.attn = kb_desc_attn_t'(roi);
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

  // a legal layer is accepted and its fields are those the walker reads
  task automatic test_legal();
    int errors_before;
    errors_before = errors;
    for (int n = 0; n < 40; n++) begin
      shape_t s;
      kb_desc_t d;
      kb_layer_t l;
      s = random_shape();
      if (n == 0) begin
        s = '{160, 96, 64, 32, 8, 4, 1, 48};
      end else if (n == 1) begin
        s = '{4095, 4095, 256, 128, 32, 1, 2, 1024};
      end else if (n == 2) begin
        s = '{1, 1, 16, 1, 1, 128, 0, 1};
      end
      d = roi_desc(s);
      decode(d, l);
      check(l.error == ErrNone, $sformatf("legal layer %0d refused with 0x%02h", n, l.error));
      check((l.op == OpRoi) && l.roi && !l.attn && !l.deform, "mode flags");
      check(
          (int'(l.roi_samples_log2) == s.samples_log2) && (int'(l.rois_last) == s.rois - 1)
            && (int'(l.roi_groups_last) == s.channels / 16 - 1),
          "ROI shape fields");
      check(
          (int'(l.in_w) == s.map_w) && (int'(l.in_h) == s.map_h) && (int'(l.out_w) == s.out_w)
            && (int'(l.out_h) == s.out_h) && (int'(l.tile_w) == s.out_w)
            && (int'(l.tile_h) == s.tile_h),
          "grid and tile");
      check(
          (l.levels[0].line_base == {d.in_base_hi.hi, d.in_base_lo[31:4]})
            && (l.levels[0].line_row_stride == d.in_row_stride[31:4])
            && (l.levels[0].line_group_stride == d.in_group_stride[31:4])
            && (int'(l.levels[0].width) == s.map_w) && (int'(l.levels[0].height) == s.map_h)
            && (l.level_live == '0),
          "map in level 0");
      check(
          (l.ofs_base == {d.ofs_base_hi.hi, d.ofs_base_lo})
            && (l.ofs_pixel_stride == d.ofs_pixel_stride),
          "ROI table and ROI stride");
      check(
          (l.out_base == {d.out_base_hi.hi, d.out_base_lo})
            && (l.out_pixel_stride == d.out_pixel_stride)
            && (l.out_row_stride == d.out_row_stride)
            && (l.out_group_stride == d.out_group_stride),
          "output tensor");
      check(l.out_row_step == AxiAddrW'(s.tile_h) * AxiAddrW'(d.out_row_stride), "tile row step");
      check(l.out_col_step == AxiAddrW'(s.out_w) * AxiAddrW'(d.out_pixel_stride),
            "tile column step");
      check(
          (int'(l.og_last) == (s.channels + 31) / 32 - 1)
            && (l.last_og_single == ((s.channels / 16) % 2 == 1)),
          "output-channel groups");
      check(
          (l.irq_en == d.ctrl.irq_en) && (l.fence == d.ctrl.fence) && (l.relu == d.ctrl.relu)
            && (l.out_zero_point == d.tile.out_zero_point),
          "control fields");
    end
    finish_test("decode_roi_legal", errors_before);
  endtask

  // every rule that names an ROI layer, alone and against the rule before it
  task automatic test_rules();
    int errors_before;
    shape_t s;
    kb_desc_t base;
    kb_desc_t d;
    errors_before = errors;
    s = '{160, 96, 64, 32, 8, 4, 1, 48};
    base = roi_desc(s);

    d = base;
    d.ctrl.opcode = kb_op_e'(4'd6);
    expect_code("opcode 6", d, ErrOpcode);

    // reserved bits of word 7, of an address word and of word 0
    d = base;
    d.attn[2] = 1'b1;
    expect_code("word 7 bit 2", d, ErrReserved);
    d = base;
    d.attn[31] = 1'b1;
    expect_code("word 7 bit 31", d, ErrReserved);
    d = base;
    d.wgt_base_hi.reserved[0] = 1'b1;
    expect_code("word 19 bit 8", d, ErrReserved);
    d = base;
    d.ofs_par_base_hi.reserved[23] = 1'b1;
    expect_code("word 29 bit 31", d, ErrReserved);
    d = base;
    d.ctrl.reserved_bit = 1'b1;
    expect_code("word 0 reserved bit", d, ErrReserved);

    // fields that must be zero
    for (int f = 0; f < 16; f++) begin
      d = base;
      unique case (f)
        0: d.ctrl.wgt_int4 = 1'b1;
        1: d.ctrl.mask_en = 1'b1;
        2: d.ctrl.offset_src_mem = 1'b1;
        3: d.ctrl.offset_groups_log2 = 2'd1;
        4: d.ctrl.pool = Pool2x2;
        5: d.ctrl.out_offsets = 1'b1;
        6: d.ctrl.pad_value = 8'd1;
        7: d.geom.kernel_h = 3'd1;
        8: d.geom.margin = 4'd1;
        9: d.tile.tile_w = 8'd1;
        10: d.wgt_base_lo = 32'h20;
        11: d.wgt_base_hi.hi = 8'd1;
        12: d.ofs_row_stride = 32'd1;
        13: d.ofs_wgt_base_lo = 32'h100;
        14: d.ofs_par_base_hi.hi = 8'h80;
        default: d.ofs_par_base_lo = 32'h10;
      endcase
      expect_code($sformatf("zero field %0d", f), d, ErrRoiField);
    end

    // shape
    d = base;
    set_roi_word(d, 3, 48);
    expect_code("samples_log2 3", d, ErrRoiShape);
    d = base;
    set_roi_word(d, 1, 0);
    expect_code("R 0", d, ErrRoiShape);
    d = base;
    set_roi_word(d, 1, 1025);
    expect_code("R 1025", d, ErrRoiShape);
    d = base;
    d.out_size.lo = 129;
    expect_code("out_w 129", d, ErrRoiShape);
    d = base;
    d.out_size.hi = 33;
    expect_code("out_h 33", d, ErrRoiShape);
    d = base;
    d.channels.lo = 24;
    d.channels.hi = 24;
    expect_code("C 24", d, ErrRoiShape);
    d = base;
    d.channels.lo = 272;
    d.channels.hi = 272;
    expect_code("C 272", d, ErrRoiShape);
    d = base;
    d.channels.hi = 48;
    expect_code("out_c 48 of 64", d, ErrRoiShape);
    d = base;
    d.channels.hi = 0;
    d.channels.lo = 16;
    expect_code("out_c 0, in_c 16", d, ErrRoiShape);
    d = base;
    d.channels.lo = 0;
    d.channels.hi = 16;
    expect_code("in_c 0, out_c 16", d, ErrRoiShape);

    // sizes, with the kernel, stride and dilation of zero accepted
    d = base;
    d.channels.lo = 0;
    d.channels.hi = 0;
    expect_code("C 0", d, ErrSize);
    d = base;
    d.out_size.lo = 0;
    expect_code("out_w 0", d, ErrSize);
    d = base;
    d.out_size.hi = 0;
    expect_code("out_h 0", d, ErrSize);
    d = base;
    d.in_size.lo = 0;
    expect_code("in_w 0", d, ErrSize);
    d = base;
    d.in_size.hi = 0;
    expect_code("in_h 0", d, ErrSize);

    // tile
    d = base;
    d.tile.tile_h = 0;
    expect_code("tile_h 0", d, ErrTileShape);
    d = base;
    d.out_size.lo = 65;
    d.tile.tile_h = 2;
    expect_code("tile_h 2 of 65 bins", d, ErrTileShape);
    d = base;
    d.out_size.lo = 1;
    d.tile.tile_h = 129;
    expect_code("tile_h 129 of 1 bin", d, ErrTileShape);
    d = base;
    d.out_size.lo = 64;
    d.out_size.hi = 1;
    d.tile.tile_h = 2;
    expect_code("tile_h 2 of 64 bins and one row", d, ErrNone);

    d = base;
    d.clip.clip_min = 8'd5;
    d.clip.clip_max = 8'd4;
    expect_code("clip", d, ErrClip);

    // alignment
    d = base;
    d.par_base_lo = 32'h8;
    expect_code("par_base 8", d, ErrAlign);
    d = base;
    d.ofs_base_lo = 32'h10;
    expect_code("ofs_base 16", d, ErrAlign);
    d = base;
    d.ofs_base_lo = 32'h1;
    expect_code("ofs_base 1", d, ErrAlign);

    // map layout
    d = base;
    d.in_pixel_stride = 32'd32;
    expect_code("pixel stride 32", d, ErrRoiLayout);
    d = base;
    d.in_pixel_stride = 32'd0;
    expect_code("pixel stride 0", d, ErrRoiLayout);
    d = base;
    d.in_base_lo[3] = 1'b1;
    expect_code("in_base 8", d, ErrRoiLayout);
    d = base;
    d.in_row_stride[2] = 1'b1;
    expect_code("row stride", d, ErrRoiLayout);
    d = base;
    d.in_group_stride[0] = 1'b1;
    expect_code("group stride", d, ErrRoiLayout);

    // order: the earlier rule of the table gives the code
    d = base;
    d.ctrl.reserved_bit = 1'b1;
    d.ctrl.mask_en = 1'b1;
    expect_code("reserved before field", d, ErrReserved);
    d = base;
    d.ctrl.pool = Pool1x2;
    set_roi_word(d, 3, 48);
    expect_code("field before shape", d, ErrRoiField);
    d = base;
    d.out_size.lo = 200;
    d.out_size.hi = 0;
    expect_code("shape before size", d, ErrRoiShape);
    d = base;
    d.out_size.hi = 0;
    d.tile.tile_h = 0;
    expect_code("size before tile", d, ErrSize);
    d = base;
    d.tile.tile_h = 0;
    d.clip.clip_min = 8'd1;
    d.clip.clip_max = 8'd0;
    expect_code("tile before clip", d, ErrTileShape);
    d = base;
    d.clip.clip_min = 8'd1;
    d.clip.clip_max = 8'd0;
    d.par_base_lo = 32'h4;
    expect_code("clip before align", d, ErrClip);
    d = base;
    d.ofs_base_lo = 32'h20 + 32'h8;
    d.in_pixel_stride = 32'd48;
    expect_code("align before layout", d, ErrAlign);
    finish_test("decode_roi_rules", errors_before);
  endtask

  // word 7 stays reserved in the modes before attention sampling
  task automatic test_other_modes();
    int errors_before;
    kb_desc_t d;
    errors_before = errors;
    d = roi_desc('{160, 96, 64, 32, 8, 4, 1, 48});
    d.ctrl.opcode = OpConv;
    expect_code("convolution with word 7 set", d, ErrReserved);
    d.attn = '0;
    expect_code("convolution with zero kernel", d, ErrKernel);
    finish_test("decode_roi_other_modes", errors_before);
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
    return d;
  endfunction

  function automatic void set_codebook(ref kb_desc_t d, input int field, input logic [39:0] base);
    d.ctrl.codebook = kb_codebook_e'(field);
    d.codebook_base_lo = base[31:0];
    d.codebook_base_hi.hi = base[39:32];
  endfunction

  // The weighted modes take a codebook, which lands in the decoded layer as read, and its
  // width sets the block size of the output-group weight stride.
  task automatic test_codebook_legal();
    int errors_before;
    errors_before = errors;
    for (int n = 0; n < 24; n++) begin
      kb_desc_t d;
      kb_layer_t l;
      int field;
      logic [39:0] base;
      d = conv_desc();
      unique case (n % 4)
        0: ;
        1: begin
          d.ctrl.opcode = OpDwConv;
          d.channels.hi = 32;
        end
        2: begin
          d.ctrl.opcode = OpMatmul;
          d.geom = '0;
          d.geom.kernel_h = 3'd1;
          d.geom.kernel_w = 3'd1;
          d.geom.stride_h = 2'd1;
          d.geom.stride_w = 2'd1;
          d.geom.dil_h = 3'd1;
          d.geom.dil_w = 3'd1;
        end
        default: begin
          d.ctrl.opcode = OpDeform;
          d.ctrl.mask_en = 1'b1;
          d.geom.margin = 4'd2;
          d.tile.tile_w = 8'd4;
          d.tile.tile_h = 8'd4;
          d.ofs_wgt_base_lo = 32'h0005_0000;
          d.ofs_par_base_lo = 32'h0006_0000;
        end
      endcase
      field = (n / 4) % 3;
      base  = {8'($urandom()), $urandom() & 32'hffff_fff0};
      set_codebook(d, field, (field == 0) ? 40'd0 : base);
      decode(d, l);
      check(l.error == ErrNone, $sformatf("codebook layer %0d refused with 0x%02h", n, l.error));
      check(int'(l.codebook) == field, $sformatf("layer %0d width %0d", n, l.codebook));
      if (field != 0) begin
        check(l.codebook_table == kb_codebook_t'(codebook_data), $sformatf("layer %0d codebook", n
              ));
      end
      if (d.ctrl.opcode == OpDeform) begin
        // two input groups, nine taps
        check(l.og_wgt_stride == AxiAddrW'(2 * 9 * (512 >> field)), $sformatf(
              "layer %0d weight stride 0x%0h", n, l.og_wgt_stride));
      end
    end
    finish_test("decode_codebook_legal", errors_before);
  endtask

  // each codebook rule alone, then against its neighbours in the order
  task automatic test_codebook_rules();
    int errors_before;
    int reads_before;
    kb_desc_t base;
    kb_desc_t roi;
    kb_desc_t d;
    errors_before = errors;
    base = conv_desc();
    set_codebook(base, 1, 40'h12_3456_7890);
    roi = roi_desc('{160, 96, 64, 32, 8, 4, 1, 48});

    d = base;
    d.ctrl.codebook = kb_codebook_e'(2'd3);
    expect_code("field 3", d, ErrCodebookField);
    d = base;
    d.ctrl.wgt_int4 = 1'b1;
    expect_code("4-bit indices with INT4", d, ErrCodebookWidth);
    d = base;
    d.ctrl.codebook = CodebookIndex2;
    d.ctrl.wgt_int4 = 1'b1;
    expect_code("2-bit indices with INT4", d, ErrCodebookWidth);
    d = roi;
    set_codebook(d, 1, 40'h10);
    expect_code("ROI with 4-bit indices", d, ErrCodebookMode);
    d = roi;
    d.ctrl.opcode = OpAttn;
    d.attn = '0;
    set_codebook(d, 2, 40'h20);
    expect_code("attention with 2-bit indices", d, ErrCodebookMode);
    for (int b = 0; b < 4; b++) begin
      d = base;
      d.codebook_base_lo[b] = 1'b1;
      expect_code($sformatf("base bit %0d", b), d, ErrCodebookAlign);
    end
    d = base;
    d.codebook_base_lo = 32'hffff_fff0;
    d.codebook_base_hi.hi = 8'hff;
    expect_code("base at the top", d, ErrNone);

    // reserved bits that stay the reserved-bit error
    d = conv_desc();
    d.codebook_base_hi = 32'h8000_0000;
    expect_code("plain, word 31 bit 31", d, ErrReserved);
    d = conv_desc();
    d.codebook_base_lo = 32'h10;
    expect_code("plain, word 30 set", d, ErrReserved);
    d = conv_desc();
    d.codebook_base_hi.hi = 8'h01;
    expect_code("plain, word 31 bit 0", d, ErrReserved);
    d = conv_desc();
    d.ctrl.reserved_b24 = 1'b1;
    expect_code("word 0 bit 24", d, ErrReserved);
    d = roi;
    d.codebook_base_lo = 32'h1;
    expect_code("ROI, word 30 set", d, ErrReserved);
    d = roi;
    d.ctrl.opcode = OpAttn;
    d.attn = '0;
    d.codebook_base_hi = 32'h1;
    expect_code("attention, word 31 set", d, ErrReserved);
    d = base;
    d.codebook_base_hi.reserved[23] = 1'b1;
    expect_code("codebook, word 31 bit 31", d, ErrReserved);
    d = base;
    d.codebook_base_hi.reserved[0] = 1'b1;
    expect_code("codebook, word 31 bit 8", d, ErrReserved);
    d = base;
    d.ctrl.codebook = kb_codebook_e'(2'd3);
    d.codebook_base_hi.reserved[4] = 1'b1;
    expect_code("field 3, word 31 bit 12", d, ErrReserved);
    d = base;
    d.ctrl.reserved[0] = 1'b1;
    expect_code("word 0 bit 27", d, ErrReserved);

    // order
    d = base;
    d.ctrl.opcode = kb_op_e'(4'd7);
    d.ctrl.codebook = kb_codebook_e'(2'd3);
    expect_code("opcode before field", d, ErrOpcode);
    d = roi;
    d.ctrl.codebook = kb_codebook_e'(2'd3);
    d.ctrl.wgt_int4 = 1'b1;
    expect_code("field before width", d, ErrCodebookField);
    d = roi;
    set_codebook(d, 2, 40'h8);
    d.ctrl.wgt_int4 = 1'b1;
    expect_code("width before mode", d, ErrCodebookWidth);
    d = roi;
    set_codebook(d, 1, 40'h8);
    expect_code("mode before align", d, ErrCodebookMode);
    d = roi;
    set_codebook(d, 1, 40'h0);
    d.ctrl.mask_en = 1'b1;
    expect_code("mode before the ROI fields", d, ErrCodebookMode);
    d = base;
    d.codebook_base_lo = 32'h4;
    d.geom.kernel_h = 3'd0;
    expect_code("align before kernel", d, ErrCodebookAlign);
    d = base;
    d.codebook_base_lo = 32'h4;
    d.ctrl.opcode = OpDwConv;
    d.ctrl.wgt_int4 = 1'b1;
    expect_code("width before align and the weight width", d, ErrCodebookWidth);

    // reads follow the field and the mode, not the rules
    reads_before = codebook_reads;
    d = base;
    d.ctrl.reserved_bit = 1'b1;
    expect_code("reserved with a codebook read", d, ErrReserved);
    d = base;
    d.codebook_base_lo = 32'h4;
    expect_code("misaligned with a codebook read", d, ErrCodebookAlign);
    check(codebook_reads == reads_before + 2, "failing layers read their codebook");
    finish_test("decode_codebook_rules", errors_before);
  endtask

  // A convolution told apart from the others by its bases, with plain or codebook weights.
  function automatic kb_desc_t conv_variant(int n, int field);
    kb_desc_t d;
    d = conv_desc();
    d.in_base_lo = 32'h0001_0000 + 32'(n) * 32'h100;
    d.out_base_lo = 32'h0002_0000 + 32'(n) * 32'h1000;
    set_codebook(d, field, (field == 0) ? 40'd0 : 40'h00_0007_0000 + 40'(n) * 40'h10);
    return d;
  endfunction

  // Offers a descriptor until the decoder takes it, then answers its codebook read.
  task automatic hand_over(kb_desc_t d);
    @(negedge clk);
    desc = d;
    desc_valid = 1'b1;
    do @(posedge clk); while (!desc_ready);
    @(negedge clk);
    desc_valid = 1'b0;
    if (reads_codebook(d)) begin
      answered_codebook = {$urandom(), $urandom(), $urandom(), $urandom()};
      repeat ($urandom_range(1, 30)) @(negedge clk);
      table_data  = answered_codebook;
      table_valid = 1'b1;
      @(negedge clk);
      table_valid = 1'b0;
      table_data  = '0;
    end
  endtask

  // Offers a descriptor for one cycle, as the fetch unit does when the hold of a switch rises
  // in the next cycle, and leaves it on the port as the fetch unit leaves it in its slot.
  task automatic offer_one_cycle(kb_desc_t d);
    @(negedge clk);
    desc = d;
    desc_valid = 1'b1;
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  // the layer of a descriptor, in the fields that tell the test's descriptors apart
  function automatic bit layer_of(kb_layer_t l, kb_desc_t d);
    bit coded;
    bit table_ok;
    coded = reads_codebook(d);
    table_ok = !coded || (l.codebook_table == kb_codebook_t'(answered_codebook));
    return (l.error == ErrNone) && (l.op == d.ctrl.opcode)
        && (l.in_base == {d.in_base_hi.hi, d.in_base_lo})
        && (l.out_base == {d.out_base_hi.hi, d.out_base_lo})
        && (l.codebook == (coded ? d.ctrl.codebook : CodebookPlain)) && table_ok;
  endfunction

  function automatic string unexpected_layer(string what, kb_layer_t l);
    return $sformatf("%s: layer of out_base 0x%0h offered, and no descriptor was handed over", what,
                     l.out_base);
  endfunction

  // Takes the next layer and checks it against the next descriptor handed over.
  task automatic take_layer(string what, output kb_layer_t l);
    int waited;
    kb_desc_t d;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!layer_valid && (waited < LayerWaitCycles));
    l = layer;
    if (!layer_valid) begin
      check(1'b0, $sformatf("%s: no layer offered in %0d cycles", what, LayerWaitCycles));
      return;
    end
    if (handed.size() == 0) begin
      check(1'b0, unexpected_layer(what, l));
    end else begin
      d = handed.pop_front();
      check(layer_of(l, d), $sformatf(
            "%s: layer of out_base 0x%0h, not the one handed over", what, l.out_base));
    end
    @(negedge clk);
    layer_ready = 1'b1;
    @(negedge clk);
    layer_ready = 1'b0;
  endtask

  task automatic expect_no_layer(string what, int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (layer_valid) begin
        check(1'b0, unexpected_layer(what, layer));
        break;
      end
    end
  endtask

  // The fetch unit withdraws an offered descriptor when the hold of a switch rises and keeps it
  // as not handed over. Every layer must be a descriptor handed over in a handshake, in order.
  task automatic test_withdrawn_valid();
    int errors_before;
    kb_layer_t l;
    kb_desc_t next;
    errors_before = errors;
    handed.delete();
    watch_handover = 1'b1;

    // withdrawn while a decoded layer waits for the walker
    hand_over(conv_variant(1, 0));
    do @(posedge clk); while (!layer_valid);
    offer_one_cycle(conv_variant(2, 0));
    take_layer("held layer", l);
    expect_no_layer("withdrawn beside a held layer", 100);
    hand_over(conv_variant(3, 2));
    take_layer("after the held layer", l);

    // withdrawn while a descriptor is being decoded
    hand_over(conv_variant(4, 0));
    offer_one_cycle(conv_variant(5, 0));
    take_layer("decoding layer", l);
    expect_no_layer("withdrawn during a decode", 100);
    hand_over(conv_variant(6, 0));
    take_layer("after the decoding layer", l);

    // An idle decoder with no layer sees the descriptor for one cycle, and the hold then lasts
    // for a wait for idle. The next client's descriptor follows.
    offer_one_cycle(conv_variant(7, 0));
    repeat (HoldCycles) @(negedge clk);
    next = conv_variant(8, 1);
    fork
      hand_over(next);
      for (int n = 0; n < 3; n++) begin
        take_layer("at the switch", l);
        if (l.out_base == {next.out_base_hi.hi, next.out_base_lo}) break;
      end
    join
    expect_no_layer("after the switch", 100);
    check(handed.size() == 0, $sformatf("%0d handed over and never offered", handed.size()));

    watch_handover = 1'b0;
    finish_test("decode_withdrawn_valid", errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    layer_ready = 1'b0;
    table_valid = 1'b0;
    table_data = '0;
    codebook_data = '0;
    codebook_reads = 0;
    watch_handover = 1'b0;
    answered_codebook = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_legal();
    test_rules();
    test_other_modes();
    test_codebook_legal();
    test_codebook_rules();
    test_withdrawn_valid();

    $display("cmd_decode: %0d checks, %0d wrong", checks, errors);
    $display("cmd_decode: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
