module tb_kb_tile_seq;
  import kb_pkg::*;
  import kb_gather_pkg::*;

  localparam int PopToCopy = 3;
  localparam int Computes = 360;
  localparam int ClearCompute = 90;
  localparam int ResetCompute = 200;
  localparam int WatchdogCycles = 3_000_000;
  localparam int BlockRows = 16;
  localparam int RoiCaseCount = 24;
  localparam string RoiCases[RoiCaseCount] = '{
      "rounding_tie",
      "x.at_minus_one",
      "x.at_zero",
      "x.at_last",
      "x.at_size",
      "x.just_below",
      "x.just_above",
      "x.far_low",
      "x.far_high",
      "y.at_minus_one",
      "y.at_zero",
      "y.at_last",
      "y.at_size",
      "y.just_below",
      "y.just_above",
      "y.far_low",
      "y.far_high",
      "samples_1",
      "samples_2",
      "samples_4",
      "width_bins_zero",
      "width_bins_one",
      "width_bins_all",
      "negative_step"
  };

  typedef enum int {
    KindConvInt8,
    KindConvInt4,
    KindMatmul,
    KindOffsetConv,
    KindDeformInt8,
    KindDeformInt8Pair,
    KindDeformInt4,
    KindDeformInt4Pair,
    KindDepthwise,
    KindAttn,
    KindLevel,
    KindRoi,
    KindRoiEntry,
    KindCodebookEntry,
    Kinds
  } kind_e;

  typedef struct {
    kb_compute_t cmd;
    int          kind;
    bit          one_pixel;
    bit          odd_groups;
  } job_t;

  typedef struct {
    kb_step_t        step;
    kb_deform_step_t deform;
    bit              deform_checked;
    bit              w_buffer;
    int              block;
    bit              weights_checked;
    int              unit_half;
    kb_attn_step_t   attn;
    bit              attn_checked;
    string           group;
    kb_codebook_e    codebook;
    kb_codebook_t    entries;
    bit              depthwise;
    int              element;
    int              half;
    int              compute;
  } expect_t;

  typedef struct {
    expect_t entry;
    int      age;
  } flight_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic cmd_valid;
  kb_compute_t cmd;
  logic cmd_ready;
  logic step_valid;
  kb_step_t step;
  kb_deform_step_t step_deform;
  logic step_ready;
  kb_attn_step_t step_attn;
  logic ref_req_valid;
  kb_ref_request_t ref_req;
  logic ref_req_ready;
  logic ref_valid;
  kb_ref_point_t ref_point;
  logic ref_ready;
  logic rd_valid;
  logic rd_buffer;
  logic [WgtAddrW-1:0] rd_addr;
  logic [WgtWordW-1:0] rd_data;
  logic shadow_we;
  logic [3:0] shadow_row;
  logic [WgtWordW-1:0] shadow_data;
  logic swap;
  logic wgt_ready;
  logic pass_pop;
  logic w_free;
  logic w_free_buffer;

  job_t jobs_q[$];
  kb_level_t tb_table[AttnLevels];
  kb_ref_point_t ref_sets_q[$][$];
  kb_ref_point_t ref_stream_q[$];
  int ref_requests_seen;
  int ref_request_errors;
  int ref_percent;
  int attn_layers;
  bit full_rate;
  bit attn_running;
  int attn_bubbles;
  int attn_full_steps;
  int attn_ties;
  kb_roi_affine_t tb_affine;
  int roi_pair_row;
  int roi_cases[string];
  string roi_case_order[$];
  bit roi_running;
  int roi_bubbles;
  int roi_full_steps;
  expect_t expect_q[$];
  expect_t queue_q[$];
  flight_t flight_q[$];
  bit free_q[$];
  logic [WgtWordW-1:0] shadow[BlockRows];
  logic [WgtWordW-1:0] active[BlockRows];
  bit pop_now;
  bit cmd_taken;
  int queue_limit;
  int pop_percent;
  int accepted;
  int drain_cycles;

  string check_order[$];
  int check_count[string];
  int check_errors[string];
  int kind_jobs[Kinds];
  int one_pixel_jobs;
  int odd_group_jobs;
  int weight_waits;
  kb_codebook_t tb_entries;
  bit entry_pushed;
  int codebook_jobs[3];
  int depthwise_codebook_jobs;
  int codebook_after_plain;
  int plain_after_codebook;
  int codebook_changes_in_flight;
  kb_codebook_e last_pass_codebook;
  bit last_pass_unit;
  int last_codebook_compute;
  kb_codebook_t last_codebook_entries;
  bit pass16_running;
  bit pass16_started;
  int pass16_waits;
  int pass16_passes;

  string codebook_names[3] = '{"", ".index4", ".index2"};

  string kind_names[Kinds] = '{
      "conv_int8",
      "conv_int4",
      "matmul",
      "offset_conv",
      "deform_int8",
      "deform_int8_pair",
      "deform_int4",
      "deform_int4_pair",
      "depthwise",
      "attention",
      "level_entry",
      "roi",
      "roi_entry",
      "codebook_entry"
  };

  kb_tile_seq #(
      .PopToCopy(PopToCopy)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .cmd_all_clear_i         (clear),
      .cmd_seq_compute_valid_i (cmd_valid),
      .cmd_seq_compute_i       (cmd),
      .cmd_seq_compute_ready_o (cmd_ready),
      .seq_agen_step_valid_o   (step_valid),
      .seq_agen_step_o         (step),
      .seq_agen_deform_o       (step_deform),
      .seq_agen_attn_o         (step_attn),
      .seq_agen_step_ready_i   (step_ready),
      .seq_agen_ref_req_valid_o(ref_req_valid),
      .seq_agen_ref_req_o      (ref_req),
      .seq_agen_ref_req_ready_i(ref_req_ready),
      .agen_seq_ref_valid_i    (ref_valid),
      .agen_seq_ref_i          (ref_point),
      .agen_seq_ref_ready_o    (ref_ready),
      .seq_wspad_rd_valid_o    (rd_valid),
      .seq_wspad_rd_buffer_o   (rd_buffer),
      .seq_wspad_rd_addr_o     (rd_addr),
      .wspad_seq_rd_data_i     (rd_data),
      .seq_mac_shadow_we_o     (shadow_we),
      .seq_mac_shadow_row_o    (shadow_row),
      .seq_mac_shadow_data_o   (shadow_data),
      .mac_seq_swap_i          (swap),
      .seq_gather_wgt_ready_o  (wgt_ready),
      .gather_seq_pass_pop_i   (pass_pop),
      .seq_cmd_w_free_o        (w_free),
      .seq_cmd_w_free_buffer_o (w_free_buffer)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle watchdog, so a hang fails the test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
  end

  function automatic void count(string name, bit ok);
    if (!check_count.exists(name)) begin
      check_order.push_back(name);
      check_count[name]  = 0;
      check_errors[name] = 0;
    end
    check_count[name]++;
    if (!ok) begin
      check_errors[name]++;
    end
  endfunction

  // every weight word names its own bank and address
  function automatic logic [WgtWordW-1:0] weight_word(bit buffer, int addr);
    logic [WgtWordW-1:0] word;
    for (int i = 0; i < WgtWordW / 32; i++) begin
      word[32*i+:32] = {buffer, 3'(i), 12'(addr), 16'(addr * 40503 + i * 97 + int'(buffer) * 7)};
    end
    return word;
  endfunction

  // Expected row r of a pass's block from the bank words as the testbench serves them. A chunk
  // packs its blocks from the bank's start, block k at byte 512k, 256k or 128k. Depthwise
  // elements of E = 16, 8 or 4 bytes lie as in memory, element k of the compute at byte
  // E x (k + p) for its first position p. Field n of a block is the weight that an INT8 block
  // holds at byte n = 32r + c, and field i of an element the weight of channel i, low bits first.
  function automatic logic [WgtWordW-1:0] expected_row(expect_t e, int r);
    logic [WgtWordW-1:0] row;
    logic [WgtWordW-1:0] word;
    int bits;
    int position;
    int index;
    logic [7:0] value;
    bits = (e.codebook == CodebookIndex4) ? 4 : (e.codebook == CodebookIndex2) ? 2 : 8;
    row  = '0;
    for (int c = 0; c < ArrayCols; c++) begin
      if (e.depthwise) begin
        position = e.element * ChanPerGroup * bits + r * bits;
      end else begin
        position = e.block * BlockRows * ArrayCols * bits + (ArrayCols * r + c) * bits;
      end
      word  = weight_word(e.w_buffer, position / WgtWordW);
      index = int'(word >> (position % WgtWordW)) & ((1 << bits) - 1);
      value = (e.codebook == CodebookPlain) ? 8'(index) : e.entries[index];
      if (!e.depthwise) begin
        row[8*c+:8] = value;
      end else if (c == ChanPerGroup * e.half + r) begin
        row[8*c+:8] = value;
      end
    end
    return row;
  endfunction

  // Expected steps of one compute, from the loop order of the microarchitecture: blocks with
  // the tap fastest, for each block a live pass and, in a pair, its replay pass for the
  // second group, pixels in raster order, and in deformable INT4 the even group's step of a
  // pixel ahead of the odd group's.
  function automatic void expand(job_t job);
    kb_compute_t c;
    bit deform;
    bit pair;
    bit staged;
    int taps;
    int pixels;
    int tap;
    int group;
    int groups_log2;
    int passes;
    int halves;
    int ky;
    int kx;
    int channel_group;
    int offset_group;
    bit low;
    bit pass_end;
    bit block_end;
    bit final_step;
    expect_t e;
    c = job.cmd;
    deform = (c.op == OpDeform) && c.deform_phase;
    pair = deform && c.pair;
    staged = deform && c.int4;
    taps = int'(c.kernel_h) * int'(c.kernel_w);
    pixels = int'(c.tile_w) * int'(c.tile_h);
    tap = int'(c.first_tap);
    group = int'(c.first_group);
    groups_log2 = int'(c.offset_groups_log2);
    passes = pair ? 2 : 1;
    halves = staged ? 2 : 1;
    for (int b = 0; b < int'(c.blocks); b++) begin
      ky = tap / int'(c.kernel_w);
      kx = tap % int'(c.kernel_w);
      for (int rep = 0; rep < passes; rep++) begin
        for (int p = 0; p < pixels; p++) begin
          for (int h = 0; h < halves; h++) begin
            low = staged && (h == 0);
            pass_end = (p == pixels - 1) && !low;
            block_end = pass_end && (b == int'(c.blocks) - 1);
            final_step = block_end && (rep == passes - 1);
            channel_group = group + (staged ? h : 0);
            offset_group = channel_group / ((c.ofs_group_size == 0) ? 1 : int'(c.ofs_group_size));
            if (offset_group > (1 << groups_log2) - 1) begin
              offset_group = (1 << groups_log2) - 1;
            end
            e.step = '0;
            e.deform = '0;
            e.step.tag.pixel = PixelW'(p);
            e.step.tag.c_buffer = c.c_buffer ^ (rep == 1);
            e.step.tag.pass_start = (p == 0) && !low;
            e.step.tag.first_pass = (b == 0) && c.c_first && !low;
            e.step.tag.c_done = block_end && c.c_last;
            e.step.tag.a_done = final_step && c.a_last;
            e.step.tag.a_buffer = c.a_buffer;
            e.step.tag.instr_last = final_step;
            e.step.tag.stage_low = low;
            e.step.tag.replay = (rep == 1);
            e.step.tag.replay_write = pair && (rep == 0);
            e.step.tag.acc_map_low = staged;
            e.step.pos_y = c.origin_y + PosW'((p / int'(c.tile_w)) * int'(c.stride_h)
                + ky * int'(c.dil_h));
            e.step.pos_x = c.origin_x + PosW'((p % int'(c.tile_w)) * int'(c.stride_w)
                + kx * int'(c.dil_w));
            e.step.group = GroupW'(channel_group);
            e.step.tap = TapW'(tap);
            e.step.int4 = c.int4;
            e.step.deform = deform;
            e.step.mask_en = c.mask_en;
            e.step.window_y = c.window_y;
            e.step.window_x = c.window_x;
            e.step.in_h = c.in_h;
            e.step.in_w = c.in_w;
            e.step.half_width = c.half_width;
            e.step.plane = c.plane;
            e.step.pad_value = c.pad_value;
            e.step.second_absent = c.int4 && (group == int'(c.group_last)) && (!deform || h == 1);
            e.deform.offset_groups_log2 = c.offset_groups_log2;
            e.deform.ofs_group = 2'(offset_group);
            e.deform.o_done = final_step && deform && c.o_last;
            e.deform.window_h = c.window_h;
            e.deform.window_w = c.window_w;
            e.deform.in_base = c.line_base;
            e.deform.in_row_stride = c.line_row_stride;
            e.deform.in_group_stride = c.line_group_stride;
            e.deform_checked = deform;
            e.w_buffer = c.w_buffer;
            e.block = (rep == 1) ? int'(c.blocks) + b : b;
            e.weights_checked = !low;
            e.unit_half = -1;
            e.attn = '0;
            e.attn_checked = 1'b0;
            e.codebook = c.codebook;
            e.entries = tb_entries;
            e.depthwise = (c.op == OpDwConv);
            e.element = b + int'(c.dw_position);
            e.half = int'(c.group_odd) ^ ((b / taps) % 2);
            e.compute = accepted;
            e.group = {
              kind_names[job.kind],
              codebook_names[int'(c.codebook)],
              job.one_pixel ? ".one_pixel" : "",
              job.odd_groups ? ".odd_groups" : ""
            };
            expect_q.push_back(e);
          end
        end
      end
      tap++;
      if (tap == taps) begin
        tap = 0;
        group += c.int4 ? 2 : 1;
      end
    end
  endfunction

  // A compute as the command processor would issue it: a chunk of consecutive blocks of one
  // output-channel group, or of a pair in the deformable phase. A depthwise chunk holds every tap
  // of one or two groups. Convolution, depthwise, matrix-multiply and deformable main weights
  // of INT8 layers may be codebook-coded.
  function automatic job_t random_job(int forced_kind = -1, int forced_codebook = -1,
                                      bit pass16 = 1'b0);
    job_t job;
    kb_compute_t c;
    int kind;
    int groups;
    int groups_log2;
    int taps;
    int total;
    int blocks_max;
    int start;
    int tile_w;
    c = '0;
    kind = (forced_kind >= 0) ? forced_kind : $urandom_range(KindAttn - 1);
    c.op = OpConv;
    c.int4 = kind inside {KindConvInt4, KindDeformInt4, KindDeformInt4Pair};
    c.kernel_h = 3'($urandom_range(7, 1));
    c.kernel_w = 3'($urandom_range(7, 1));
    c.stride_h = 2'($urandom_range(2, 1));
    c.stride_w = 2'($urandom_range(2, 1));
    c.dil_h = 3'($urandom_range(4, 1));
    c.dil_w = 3'($urandom_range(4, 1));
    groups = $urandom_range(6, 1);
    groups_log2 = 0;
    if (kind == KindMatmul) begin
      c.op = OpMatmul;
      c.int4 = 1'($urandom_range(1));
      {c.kernel_h, c.kernel_w, c.stride_h, c.stride_w, c.dil_h, c.dil_w} = {
        3'd1, 3'd1, 2'd1, 2'd1, 3'd1, 3'd1
      };
    end
    if (kind inside {[KindOffsetConv : KindDeformInt4Pair]}) begin
      c.op = OpDeform;
      c.deform_phase = (kind != KindOffsetConv);
      c.kernel_h = 3'd3;
      c.kernel_w = 3'd3;
    end
    if (c.deform_phase) begin
      groups_log2 = $urandom_range(2);
      groups = (1 << groups_log2) * $urandom_range(3, 1);
      if (c.int4 && (groups_log2 == 0) && ($urandom_range(1) == 0)) begin
        groups = 2 * $urandom_range(2) + 1;
      end
      c.pair = kind inside {KindDeformInt8Pair, KindDeformInt4Pair};
      c.mask_en = 1'($urandom_range(1));
      c.offset_groups_log2 = 2'(groups_log2);
      c.ofs_group_size = GroupW'(groups >> groups_log2);
      c.o_last = 1'($urandom_range(1));
      c.line_base = LineAddrW'({$urandom, $urandom});
      c.line_row_stride = LineStrideW'($urandom);
      c.line_group_stride = LineStrideW'($urandom);
      c.window_h = HalfWidthW'($urandom);
      c.window_w = HalfWidthW'($urandom);
    end
    taps = int'(c.kernel_h) * int'(c.kernel_w);
    total = taps * (c.int4 ? (groups + 1) / 2 : groups);
    blocks_max = c.pair ? 16 : 32;
    if (blocks_max > total) begin
      blocks_max = total;
    end
    c.blocks = 6'($urandom_range(blocks_max, 1));
    start = $urandom_range(total - int'(c.blocks));
    c.first_tap = TapW'(start % taps);
    c.first_group = GroupW'((start / taps) * (c.int4 ? 2 : 1));
    c.group_last = GroupW'(groups - 1);
    if (kind == KindDepthwise) begin
      c.op = OpDwConv;
      c.kernel_h = ($urandom_range(1) == 0) ? 3'd3 : 3'd5;
      c.kernel_w = c.kernel_h;
      taps = int'(c.kernel_h) * int'(c.kernel_w);
      groups = (taps == 9) ? $urandom_range(2, 1) : 1;
      c.blocks = 6'(taps * groups);
      c.first_tap = '0;
      c.first_group = GroupW'((groups == 2) ? 0 : $urandom_range(1));
      c.group_last = GroupW'(1);
      c.group_odd = 1'($urandom_range(1));
    end
    if ((kind inside {KindConvInt8, KindMatmul, KindDeformInt8, KindDeformInt8Pair, KindDepthwise})
        && !c.int4) begin
      c.codebook = kb_codebook_e'((forced_codebook >= 0) ? forced_codebook : $urandom_range(2));
    end
    // a depthwise chunk's first position has its group's parity, and 32 / E elements fit a word
    if (kind == KindDepthwise) begin
      c.dw_position = {2'($urandom_range(3) >> (2 - int'(c.codebook))), c.group_odd};
    end

    // tiles of one pixel in a sixth of the computes, else up to 128 pixels
    if (pass16) begin
      c.tile_w = 8'd4;
      c.tile_h = 8'd4;
    end else if ($urandom_range(5) == 0) begin
      c.tile_w = 8'd1;
      c.tile_h = 8'd1;
    end else begin
      tile_w   = $urandom_range(16, 1);
      c.tile_w = 8'(tile_w);
      c.tile_h = 8'($urandom_range(TilePixels / tile_w, 1));
      if ($urandom_range(3) == 0) begin
        c.tile_h = 8'(TilePixels / tile_w);
      end
    end
    c.origin_y = PosW'($urandom_range(240)) - PosW'(8);
    c.origin_x = PosW'($urandom_range(240)) - PosW'(8);
    c.window_y = PosW'($urandom_range(240)) - PosW'(12);
    c.window_x = PosW'($urandom_range(240)) - PosW'(12);
    c.in_h = DimW'($urandom_range(400, 1));
    c.in_w = DimW'($urandom_range(400, 1));
    c.half_width = HalfWidthW'($urandom);
    c.plane = PlaneW'($urandom);
    c.pad_value = c.deform_phase ? 8'd0 : 8'($urandom);
    c.a_buffer = 1'($urandom_range(1));
    c.w_buffer = 1'($urandom_range(1));
    c.c_buffer = 1'($urandom_range(1));
    c.c_first = 1'($urandom_range(1));
    c.c_last = 1'($urandom_range(1));
    c.a_last = 1'($urandom_range(1));
    job.cmd = c;
    job.kind = kind;
    job.one_pixel = (c.tile_w == 8'd1) && (c.tile_h == 8'd1);
    job.odd_groups = c.int4 && (groups % 2 == 1)
        && (int'(c.first_group) + 2 * ((int'(c.first_tap) + int'(c.blocks) - 1) / taps)
            >= groups - 1);
    return job;
  endfunction

  // scenarios of the codebook computes: widths, depthwise, and a codebook compute taken while
  // an earlier one with another codebook still has steps to run
  function automatic void note_codebook(kb_compute_t c);
    bit other;
    codebook_jobs[int'(c.codebook)]++;
    depthwise_codebook_jobs += int'((c.op == OpDwConv) && (c.codebook != CodebookPlain));
    if (c.codebook == CodebookPlain) begin
      return;
    end
    other = 1'b0;
    foreach (expect_q[i]) begin
      other = other || ((expect_q[i].compute == last_codebook_compute)
                        && (expect_q[i].entries != tb_entries));
    end
    foreach (queue_q[i]) begin
      other = other || ((queue_q[i].compute == last_codebook_compute)
                        && (queue_q[i].entries != tb_entries));
    end
    codebook_changes_in_flight += int'(other);
    last_codebook_compute = accepted;
  endfunction

  // consecutive passes at the array, one plain and one codebook-coded
  function automatic void note_pass(expect_t e);
    bit unit;
    unit = (e.unit_half >= 0);
    if (!unit && !last_pass_unit) begin
      codebook_after_plain += int'((e.codebook != CodebookPlain)
                                   && (last_pass_codebook == CodebookPlain));
      plain_after_codebook += int'((e.codebook == CodebookPlain)
                                   && (last_pass_codebook != CodebookPlain));
    end
    last_pass_unit = unit;
    last_pass_codebook = e.codebook;
  endfunction

  // A codebook layer's computes follow its codebook entry, and a new layer often brings a new
  // codebook, so a codebook compute gets a fresh entry half of the time.
  task automatic push_job(job_t job);
    job_t entry;
    kb_codebook_t codebook;
    if ((job.cmd.codebook != CodebookPlain) && (!entry_pushed || ($urandom_range(1) == 0))) begin
      for (int i = 0; i < CodebookEntries; i++) begin
        codebook[i] = 8'($urandom);
      end
      entry.cmd = kb_codebook_entry(codebook);
      entry.kind = KindCodebookEntry;
      entry.one_pixel = 1'b0;
      entry.odd_groups = 1'b0;
      jobs_q.push_back(entry);
      entry_pushed = 1'b1;
    end
    jobs_q.push_back(job);
  endtask

  // A level entry fills the table; an attention compute walks its queries, levels and points
  // with that table and the reference points that the address generator will return for it.
  function automatic void expand_attention(job_t job);
    kb_compute_t c;
    kb_ref_point_t refs[$];
    int levels;
    int points;
    int record;
    expect_t e;
    c = job.cmd;
    if (c.level_entry) begin
      tb_table[c.level] = kb_entry_level(c);
      return;
    end
    levels = int'(c.levels_last) + 1;
    points = int'(c.points_last) + 1;
    record = 0;
    for (int q = 0; q < int'(c.tile_w); q++) begin
      kb_ref_point_t r;
      r.rx = RefW'($urandom());
      r.ry = RefW'($urandom());
      // corners of the map, and 512 / 65536 of a level, a rounding tie when its size is odd
      case ($urandom_range(
          7
      ))
        0: r = '{ry: 16'hffff, rx: 16'h0000};
        1: r = '{ry: 16'h0200, rx: 16'h0200};
        2: r = '{ry: 16'h0000, rx: 16'hffff};
        default: ;
      endcase
      refs.push_back(r);
      for (int l = 0; l < levels; l++) begin
        for (int p = 0; p < points; p++) begin
          bit point_last;
          bit last;
          kb_level_t v;
          v = tb_table[l];
          point_last = (l == levels - 1) && (p == points - 1);
          last = point_last && (q == int'(c.tile_w) - 1);
          e.step = '0;
          e.deform = '0;
          e.attn = '0;
          e.step.tag.pixel = PixelW'(q);
          e.step.tag.c_buffer = c.c_buffer;
          e.step.tag.pass_start = point_last && (q == 0);
          e.step.tag.first_pass = 1'b1;
          e.step.tag.c_done = last && c.c_last;
          e.step.tag.a_done = last && c.a_last && !c.a_unused;
          e.step.tag.a_buffer = c.a_buffer;
          e.step.tag.instr_last = last;
          e.step.tag.acc_map_low = (levels * points > 1);
          e.step.tag.attn = 1'b1;
          e.step.tag.point_last = point_last;
          e.step.tag.query_last_point = QueryPointW'(levels * points - 1);
          e.step.group = c.first_group;
          e.step.deform = 1'b1;
          e.step.mask_en = 1'b1;
          e.step.window_y = PosW'(v.window_y);
          e.step.window_x = PosW'(v.window_x);
          e.step.in_h = v.height;
          e.step.in_w = v.width;
          e.step.half_width = v.half_width;
          e.step.plane = PlaneW'(v.spad_base);
          e.deform.o_done = last && c.o_last;
          e.deform.window_h = v.window_h;
          e.deform.window_w = v.window_w;
          e.deform.in_base = v.line_base;
          e.deform.in_row_stride = v.line_row_stride;
          e.deform.in_group_stride = v.line_group_stride;
          e.attn.level = AttnLevelW'(l);
          e.attn.point = AttnPointW'(p);
          e.attn.o_half = c.o_half;
          e.attn.spad_base = v.spad_base;
          e.attn.record = (OfsHalfAddrW + 1)'(record);
          attn_ties += int'((int'(r.ry) * int'(v.height)) % 1024 == 512)
              + int'((int'(r.rx) * int'(v.width)) % 1024 == 512);
          e.attn.base_y = AttnPosW'(((int'(r.ry) * int'(v.height) + 512) >> 10) - 32);
          e.attn.base_x = AttnPosW'(((int'(r.rx) * int'(v.width) + 512) >> 10) - 32);
          e.attn_checked = 1'b1;
          e.deform_checked = 1'b1;
          e.w_buffer = c.w_buffer;
          e.block = 0;
          e.weights_checked = point_last;
          e.unit_half = int'(c.first_group[0]);
          e.codebook = CodebookPlain;
          e.entries = '0;
          e.depthwise = 1'b0;
          e.compute = accepted;
          e.group = $sformatf("attention.l%0d_p%0d", levels, points);
          expect_q.push_back(e);
          record++;
        end
      end
    end
    ref_sets_q.push_back(refs);
  endfunction

  function automatic kb_level_t random_level_entry();
    kb_level_t v;
    v.line_base = LineAddrW'({$urandom(), $urandom()});
    v.line_row_stride = LineStrideW'($urandom());
    v.line_group_stride = LineStrideW'($urandom());
    v.width = DimW'($urandom_range(4095, 1));
    v.height = DimW'($urandom_range(4095, 1));
    v.window_x = DimW'($urandom());
    v.window_y = DimW'($urandom());
    v.window_w = HalfWidthW'($urandom());
    v.window_h = HalfWidthW'($urandom());
    v.half_width = HalfWidthW'($urandom());
    v.spad_base = ActAddrW'($urandom());
    return v;
  endfunction

  // one attention layer: its level entries, then tiles alternating between the halves
  task automatic push_attention_layer();
    job_t job;
    int   levels;
    int   points;
    int   tiles;
    int   group;
    levels = $urandom_range(4, 1);
    points = $urandom_range(4, 1);
    tiles  = $urandom_range(5, 1);
    group  = $urandom_range(31);
    attn_layers++;
    for (int l = 0; l < levels; l++) begin
      job.cmd = kb_level_entry(random_level_entry(), AttnLevelW'(l));
      job.kind = KindLevel;
      job.one_pixel = 1'b0;
      job.odd_groups = 1'b0;
      jobs_q.push_back(job);
    end
    for (int t = 0; t < tiles; t++) begin
      kb_compute_t c;
      int queries;
      c = '0;
      c.op = OpAttn;
      queries = $urandom_range(($urandom_range(3) == 0) ? 128 : 8, 1);
      while ((queries * levels * points + 1) / 2 + (queries + 3) / 4 > OfsWords / 2) begin
        queries = queries / 2;
      end
      c.tile_w = 8'(queries);
      c.tile_h = 8'd1;
      c.levels_last = AttnLevelW'(levels - 1);
      c.points_last = AttnPointW'(points - 1);
      c.o_half = 1'(t);
      c.o_last = 1'b1;
      c.ref_word = OfsHalfAddrW'((queries * levels * points + 1) / 2);
      c.first_group = GroupW'(group);
      c.a_buffer = 1'($urandom_range(1));
      c.w_buffer = 1'($urandom_range(1));
      c.c_buffer = 1'(t);
      c.c_first = 1'b1;
      c.c_last = 1'b1;
      c.a_last = (t == tiles - 1);
      c.a_unused = ($urandom_range(4) == 0);
      c.blocks = 6'($urandom_range(3));
      job.cmd = c;
      job.kind = KindAttn;
      job.one_pixel = (queries == 1);
      job.odd_groups = 1'b0;
      jobs_q.push_back(job);
    end
  endtask

  // ROI positions by the specification: exact sum, nearest 1/64 pixel with ties upward, the
  // border rule, and the sequencer's replacement of a coordinate more than two pixels out
  function automatic int roi_place(longint sum, int size_pixels, string axis);
    longint p;
    longint size;
    size = longint'(size_pixels);
    p = (sum + 512) >>> 10;
    if ((sum + 512) % 1024 == 0 && sum % 1024 != 0) roi_note("rounding_tie");
    if (p == -64) roi_note({axis, ".at_minus_one"});
    if (p == 0) roi_note({axis, ".at_zero"});
    if (p == 64 * (size - 1)) roi_note({axis, ".at_last"});
    if (p == 64 * size) roi_note({axis, ".at_size"});
    if (p == -65) roi_note({axis, ".just_below"});
    if (p == 64 * size + 1) roi_note({axis, ".just_above"});
    if (p >= -64 && p < 0) begin
      p = 0;
    end else if (p > 64 * (size - 1) && p <= 64 * size) begin
      p = 64 * (size - 1);
    end
    if (p < -128) begin
      roi_note({axis, ".far_low"});
      p = -128;
    end else if (p > 64 * (size + 1)) begin
      roi_note({axis, ".far_high"});
      p = 64 * (size + 1);
    end
    return int'(p);
  endfunction

  function automatic void roi_note(string name);
    if (!roi_cases.exists(name)) begin
      roi_cases[name] = 0;
      roi_case_order.push_back(name);
    end
    roi_cases[name]++;
  endfunction

  // An ROI entry sets P0, u and v; a COMPUTE walks its bin rows, bins, sample rows and samples,
  // a bin past w_r as one step two pixels left of the map.
  function automatic void expand_roi(job_t job);
    kb_compute_t c;
    int samples;
    int rows;
    int cols;
    expect_t e;
    c = job.cmd;
    if (c.roi_entry) begin
      tb_affine = kb_entry_roi(c);
      return;
    end
    if (c.roi_restart) roi_pair_row = 0;
    samples = 1 << int'(c.roi_samples_log2);
    rows = int'(c.tile_h);
    cols = int'(c.tile_w);
    roi_note($sformatf("samples_%0d", samples));
    if (int'(c.roi_width_bins) == 0) roi_note("width_bins_zero");
    if (int'(c.roi_width_bins) == 1) roi_note("width_bins_one");
    if (int'(c.roi_width_bins) == cols) roi_note("width_bins_all");
    if (tb_affine.u_x < 0 || tb_affine.v_y < 0) roi_note("negative_step");
    for (int i = 0; i < rows; i++) begin
      for (int j = 0; j < cols; j++) begin
        bit outside;
        int points;
        outside = (j >= int'(c.roi_width_bins));
        points  = outside ? 1 : samples * samples;
        for (int k = 0; k < points; k++) begin
          longint n;
          longint m;
          bit point_last;
          bit last;
          int column;
          int row;
          column = j * samples + k % samples;
          row = (roi_pair_row + i) * samples + k / samples;
          n = longint'(column);
          m = longint'(row);
          point_last = (k == points - 1);
          last = point_last && (i == rows - 1) && (j == cols - 1);
          e.step = '0;
          e.deform = '0;
          e.attn = '0;
          e.step.tag.pixel = PixelW'(i * cols + j);
          e.step.tag.c_buffer = c.c_buffer;
          e.step.tag.pass_start = point_last && (i == 0) && (j == 0);
          e.step.tag.first_pass = 1'b1;
          e.step.tag.c_done = last && c.c_last;
          e.step.tag.a_done = last && c.a_last && !c.a_unused;
          e.step.tag.a_buffer = c.a_buffer;
          e.step.tag.instr_last = last;
          e.step.tag.acc_map_low = (samples > 1);
          e.step.tag.attn = 1'b1;
          e.step.tag.point_last = point_last;
          e.step.tag.roi = 1'b1;
          e.step.tag.query_last_point = QueryPointW'(points - 1);
          e.step.group = c.first_group;
          e.step.deform = 1'b1;
          e.step.mask_en = (samples > 1);
          e.step.window_y = c.window_y;
          e.step.window_x = c.window_x;
          e.step.in_h = c.in_h;
          e.step.in_w = c.in_w;
          e.step.half_width = c.half_width;
          e.step.plane = PlaneW'(ActAddrW'(c.plane));
          e.deform.window_h = c.window_h;
          e.deform.window_w = c.window_w;
          e.deform.in_base = c.line_base;
          e.deform.in_row_stride = c.line_row_stride;
          e.deform.in_group_stride = c.line_group_stride;
          e.attn.spad_base = ActAddrW'(c.plane);
          e.attn.samples_log2 = c.roi_samples_log2;
          e.attn.load_group_odd = c.first_group[0] ^ c.slice_first_group[0];
          if (outside) begin
            e.attn.base_y = -AttnPosW'(128);
            e.attn.base_x = -AttnPosW'(128);
          end else begin
            e.attn.base_y = AttnPosW'(roi_place(
                longint'(tb_affine.p0_y) + n
                * longint'(tb_affine.u_y) + m * longint'(tb_affine.v_y),
                int'(c.in_h),
                "y"
            ));
            e.attn.base_x = AttnPosW'(roi_place(
                longint'(tb_affine.p0_x) + n
                * longint'(tb_affine.u_x) + m * longint'(tb_affine.v_x),
                int'(c.in_w),
                "x"
            ));
          end
          e.attn_checked = 1'b1;
          e.deform_checked = 1'b1;
          e.w_buffer = c.w_buffer;
          e.block = 0;
          e.weights_checked = point_last;
          e.unit_half = int'(c.first_group[0]);
          e.codebook = CodebookPlain;
          e.entries = '0;
          e.depthwise = 1'b0;
          e.compute = accepted;
          e.group = $sformatf("roi.s%0d", samples);
          expect_q.push_back(e);
        end
      end
    end
    roi_pair_row += rows;
  endfunction

  // Q16.16 coordinate of a pixel position given in 1/64 pixel
  function automatic logic signed [RoiCoordW-1:0] q16(int sixty_fourths);
    return RoiCoordW'(sixty_fourths * 1024);
  endfunction

  // a little below one of the positions -1, 0, size - 1 and size pixels, in 1/64 pixel
  function automatic int border_start(int size);
    case ($urandom_range(
        3
    ))
      0: return -67;
      1: return -3;
      2: return 64 * (size - 1) - 3;
      default: return 64 * size - 3;
    endcase
  endfunction

  // P0, u and v of one ROI, a random box or one of the cases of the test plan
  function automatic kb_roi_affine_t random_affine(int scenario, int width, int height, int cols,
                                                   int samples);
    kb_roi_affine_t a;
    int span;
    a.p0_x = RoiCoordW'($urandom_range(64 * (width + 8)) * 1024 - 4 * 65536 + $urandom_range(1023));
    a.p0_y =
        RoiCoordW'($urandom_range(64 * (height + 8)) * 1024 - 4 * 65536 + $urandom_range(1023));
    a.u_x = RoiCoordW'($urandom_range(65536 * 3) - 65536);
    a.u_y = RoiCoordW'($urandom_range(65536) - 32768);
    a.v_x = RoiCoordW'($urandom_range(65536) - 32768);
    a.v_y = RoiCoordW'($urandom_range(65536 * 3) - 65536);
    span = cols * samples;
    case (scenario)
      // whole pixels from the origin
      1: begin
        a.p0_x = q16(64 * $urandom_range(2));
        a.p0_y = q16(64 * $urandom_range(2));
        a.u_x  = q16(64);
        a.u_y  = '0;
        a.v_x  = '0;
        a.v_y  = q16(64);
      end
      // every sample on a rounding tie
      2: begin
        a.p0_x = q16($urandom_range(64 * width)) + RoiCoordW'(512);
        a.p0_y = q16($urandom_range(64 * height)) - RoiCoordW'(512);
        a.u_x  = q16($urandom_range(40) - 20);
        a.u_y  = q16($urandom_range(40) - 20);
        a.v_x  = q16($urandom_range(40) - 20);
        a.v_y  = q16($urandom_range(40) - 20);
      end
      // sweeps in 1/64 pixel across a border, upward from just below it
      3: begin
        a.p0_x = q16(border_start(width) + $urandom_range(3));
        a.p0_y = q16(border_start(height) + $urandom_range(3));
        a.u_x  = q16(1);
        a.u_y  = q16(1);
        a.v_x  = q16(1);
        a.v_y  = q16(1);
      end
      // the same downward from just above it
      4: begin
        a.p0_x = q16(border_start(width) + 8 - $urandom_range(3));
        a.p0_y = q16(border_start(height) + 8 - $urandom_range(3));
        a.u_x  = -q16(1);
        a.u_y  = -q16(1);
        a.v_x  = -q16(1);
        a.v_y  = -q16(1);
      end
      // far outside on every side, with the largest steps
      5: begin
        a.p0_x = RoiCoordW'($urandom());
        a.p0_y = RoiCoordW'($urandom());
        a.u_x  = ($urandom_range(1) == 0) ? 32'sh7fff_ffff : 32'sh8000_0000;
        a.u_y  = RoiCoordW'($urandom());
        a.v_x  = RoiCoordW'($urandom());
        a.v_y  = ($urandom_range(1) == 0) ? 32'sh7fff_ffff : 32'sh8000_0000;
      end
      // a box turned by 180 degrees
      6: begin
        a.p0_x = q16(64 * width + $urandom_range(64));
        a.p0_y = q16(64 * height + $urandom_range(64));
        a.u_x  = -RoiCoordW'($urandom_range(65536));
        a.u_y  = '0;
        a.v_x  = '0;
        a.v_y  = -RoiCoordW'($urandom_range(65536));
      end
      default: ;
    endcase
    if (span > 0 && scenario == 0 && $urandom_range(3) == 0) begin
      a.u_x = -a.u_x;
      a.v_y = -a.v_y;
    end
    return a;
  endfunction

  // one ROI layer: per ROI an entry, then for each channel group its tiles of bin rows
  task automatic push_roi_layer();
    job_t job;
    int   width;
    int   height;
    int   cols;
    int   rows_total;
    int   tile_rows;
    int   samples_log2;
    int   groups;
    int   rois;
    bit   a_flag;
    width = ($urandom_range(3) == 0) ? $urandom_range(4095, 1) : $urandom_range(40, 1);
    height = ($urandom_range(3) == 0) ? $urandom_range(4095, 1) : $urandom_range(40, 1);
    samples_log2 = $urandom_range(2);
    case ($urandom_range(
        5
    ))
      0: begin
        cols = 128;
        rows_total = $urandom_range(2, 1);
        tile_rows = 1;
      end
      1: begin
        cols = $urandom_range(4, 1);
        rows_total = 32;
        tile_rows = $urandom_range(32, 1);
      end
      default: begin
        cols = $urandom_range(12, 1);
        rows_total = $urandom_range(8, 1);
        tile_rows = $urandom_range(TilePixels / cols, 1);
      end
    endcase
    if (tile_rows > rows_total) tile_rows = rows_total;
    groups = $urandom_range(3, 1);
    rois   = $urandom_range(3, 1);
    a_flag = 1'b0;
    for (int r = 0; r < rois; r++) begin
      kb_roi_affine_t affine;
      int scenario;
      int width_bins;
      int window_w;
      int window_h;
      int window_x;
      int window_y;
      bit one_load;
      scenario = $urandom_range(9);
      affine   = random_affine(scenario, width, height, cols, 1 << samples_log2);
      case ($urandom_range(
          4
      ))
        0: width_bins = 0;
        1: width_bins = 1;
        2: width_bins = cols;
        default: width_bins = $urandom_range(cols);
      endcase
      if (width_bins > cols) width_bins = cols;
      window_w = ($urandom_range(4) == 0) ? 0 : $urandom_range(256, 1);
      window_h = (window_w == 0) ? 0 : $urandom_range(256, 1);
      window_x = ($urandom_range(1) == 0) ? 0 : $urandom_range(width - 1);
      window_y = ($urandom_range(1) == 0) ? 0 : $urandom_range(height - 1);
      one_load = 1'($urandom_range(1));
      job.cmd = kb_roi_entry(affine);
      job.kind = KindRoiEntry;
      job.one_pixel = 1'b0;
      job.odd_groups = 1'b0;
      jobs_q.push_back(job);
      for (int g = 0; g < groups; g++) begin
        for (int row = 0; row < rows_total; row += tile_rows) begin
          kb_compute_t c;
          c = '0;
          c.op = OpRoi;
          c.tile_w = 8'(cols);
          c.tile_h = 8'((rows_total - row < tile_rows) ? rows_total - row : tile_rows);
          c.roi_width_bins = 8'(width_bins);
          c.roi_samples_log2 = 2'(samples_log2);
          c.roi_restart = (row == 0);
          c.in_w = DimW'(width);
          c.in_h = DimW'(height);
          c.window_x = PosW'(window_x);
          c.window_y = PosW'(window_y);
          c.window_w = HalfWidthW'(window_w);
          c.window_h = HalfWidthW'(window_h);
          c.half_width = HalfWidthW'((window_w + 1) / 2);
          c.plane = PlaneW'(g * 64);
          c.line_base = LineAddrW'(64'h1234_5670 + r);
          c.line_row_stride = LineStrideW'(width);
          c.line_group_stride = LineStrideW'(width * height);
          c.first_group = GroupW'(g);
          c.slice_first_group = one_load ? '0 : GroupW'(g);
          c.a_buffer = 1'(r);
          c.w_buffer = 1'($urandom_range(1));
          c.c_buffer = 1'(row / tile_rows);
          c.c_first = 1'b1;
          c.c_last = 1'b1;
          c.a_last = (g == groups - 1) && (row + tile_rows >= rows_total);
          c.a_unused = (window_w == 0);
          c.blocks = 6'($urandom_range(3));
          job.cmd = c;
          job.kind = KindRoi;
          job.one_pixel = (cols == 1) && (c.tile_h == 8'd1);
          job.odd_groups = 1'b0;
          jobs_q.push_back(job);
        end
      end
    end
  endtask

  // the address generator's side: requests, then reference points in request order
  task automatic drive_references();
    ref_req_ready = full_rate || ($urandom_range(3) != 0);
    ref_valid = (ref_stream_q.size() != 0) &&
        (full_rate || (int'($urandom_range(99)) < ref_percent));
    ref_point = (ref_stream_q.size() != 0) ? ref_stream_q[0] : kb_ref_point_t'($urandom());
  endtask

  task automatic commit_references();
    if (ref_valid && ref_ready) begin
      void'(ref_stream_q.pop_front());
    end
    if (ref_req_valid && ref_req_ready) begin
      ref_requests_seen++;
      if (ref_sets_q.size() == 0 || int'(ref_req.queries) != ref_sets_q[0].size()) begin
        ref_request_errors++;
      end else begin
        foreach (ref_sets_q[0][k]) ref_stream_q.push_back(ref_sets_q[0][k]);
        void'(ref_sets_q.pop_front());
      end
    end
  endtask

  // inputs change on the falling edge
  task automatic drive();
    drive_references();
    if (cmd_taken) begin
      cmd_valid = 1'b0;
      cmd_taken = 1'b0;
    end
    if (!cmd_valid && (jobs_q.size() != 0) && ($urandom_range(3) != 0)) begin
      cmd_valid = 1'b1;
      cmd = jobs_q[0].cmd;
    end
    step_ready = (queue_q.size() < queue_limit) && (full_rate || ($urandom_range(7) != 0));
    pop_now = (queue_q.size() != 0) && (int'($urandom_range(99)) < pop_percent) &&
        (!queue_q[0].step.tag.pass_start || wgt_ready);
    if ((queue_q.size() != 0) && queue_q[0].step.tag.pass_start && !wgt_ready) begin
      weight_waits++;
      pass16_waits += int'(pass16_running && pass16_started);
    end
    pass_pop = pop_now && queue_q[0].step.tag.pass_start;
    swap = swap_due();
  endtask

  // the array copies the shadow block when a pass-start step reaches it
  function automatic bit swap_due();
    foreach (flight_q[i]) begin
      if ((flight_q[i].age == PopToCopy) && flight_q[i].entry.step.tag.pass_start) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_step(expect_t e);
    bit ok;
    ok = (step === e.step) && (step_deform.o_done === e.deform.o_done);
    if (e.attn_checked) begin
      ok = ok && (step_attn === e.attn);
    end
    if (e.deform_checked) begin
      ok = ok && (step_deform === e.deform);
    end
    count({"seq.steps.", e.group}, ok);
    if (!ok && (check_errors[{"seq.steps.", e.group}] <= 3)) begin
      $display("seq: ERROR %s step %p, expected %p", e.group, step, e.step);
      $display("seq: ERROR %s deform %p, expected %p", e.group, step_deform, e.deform);
    end
  endtask

  // A step reaches the array PopToCopy cycles after its pop. A pass-start step copies the
  // shadow block on that edge, before the edge's own shadow write, and every step must then
  // see its pass's block in the active registers.
  task automatic array_edge();
    bit ok;
    foreach (flight_q[i]) begin
      if ((flight_q[i].age == PopToCopy - 1) && flight_q[i].entry.step.tag.pass_start) begin
        active = shadow;
        note_pass(flight_q[i].entry);
      end
    end
    if (shadow_we) begin
      shadow[shadow_row] = shadow_data;
    end
    foreach (flight_q[i]) begin
      if ((flight_q[i].age == PopToCopy - 1) && flight_q[i].entry.weights_checked) begin
        ok = 1'b1;
        for (int r = 0; r < BlockRows; r++) begin
          if (flight_q[i].entry.unit_half >= 0) begin
            logic [WgtWordW-1:0] unit_row;
            unit_row = '0;
            unit_row[8*(16*flight_q[i].entry.unit_half+r)+:8] = 8'd1;
            ok = ok && (active[r] === unit_row);
          end else begin
            ok = ok && (active[r] === expected_row(flight_q[i].entry, r));
          end
        end
        count({"seq.weights.", flight_q[i].entry.group}, ok);
        if (!ok && (check_errors[{"seq.weights.", flight_q[i].entry.group}] <= 3)) begin
          $display("seq: ERROR %s pixel %0d: active block is not block %0d of W%0d",
                   flight_q[i].entry.group, flight_q[i].entry.step.tag.pixel,
                   flight_q[i].entry.block, flight_q[i].entry.w_buffer);
        end
      end
      flight_q[i].age++;
    end
    while ((flight_q.size() != 0) && (flight_q[0].age > PopToCopy)) begin
      void'(flight_q.pop_front());
    end
  endtask

  // everything that happens on the rising edge, in one place
  task automatic edge_commit();
    expect_t e;
    bit      buffer;
    commit_references();
    // with every port ready, an attention compute issues a point in every cycle
    if (full_rate && attn_running && !step_valid) begin
      attn_bubbles++;
    end
    if (full_rate && roi_running && !step_valid) begin
      roi_bubbles++;
    end
    if (step_valid && step_ready && step.tag.roi) begin
      roi_running = !step.tag.instr_last;
      roi_full_steps += int'(full_rate);
    end
    if (step_valid && step_ready && step.tag.attn && !step.tag.roi) begin
      attn_running = !step.tag.instr_last;
      attn_full_steps += int'(full_rate);
    end
    if (cmd_valid && cmd_ready) begin
      if (jobs_q[0].cmd.codebook_entry) begin
        tb_entries = kb_entry_codebook(jobs_q[0].cmd);
      end else if (jobs_q[0].cmd.op == OpRoi) begin
        expand_roi(jobs_q[0]);
      end else if (jobs_q[0].cmd.op == OpAttn) begin
        expand_attention(jobs_q[0]);
      end else begin
        note_codebook(jobs_q[0].cmd);
        expand(jobs_q[0]);
        free_q.push_back(jobs_q[0].cmd.w_buffer);
      end
      kind_jobs[jobs_q[0].kind]++;
      one_pixel_jobs += int'(jobs_q[0].one_pixel);
      odd_group_jobs += int'(jobs_q[0].odd_groups);
      void'(jobs_q.pop_front());
      accepted++;
      cmd_taken = 1'b1;
    end
    if (step_valid && step_ready) begin
      if (expect_q.size() == 0) begin
        count("seq.steps.unexpected", 1'b0);
      end else begin
        e = expect_q.pop_front();
        check_step(e);
        queue_q.push_back(e);
      end
    end
    array_edge();
    if (pop_now) begin
      if (queue_q[0].step.tag.pass_start && pass16_running) begin
        pass16_started = 1'b1;
        pass16_passes++;
      end
      flight_q.push_back('{entry: queue_q.pop_front(), age: 0});
    end
    if (w_free) begin
      buffer = (free_q.size() != 0) ? free_q.pop_front() : !w_free_buffer;
      count("seq.w_free", buffer == w_free_buffer);
    end
    if (rd_valid) begin
      rd_data <= weight_word(rd_buffer, int'(rd_addr));
    end
  endtask

  task automatic run(int jobs);
    for (int j = 0; j < jobs; j++) begin
      if ($urandom_range(6) == 0) begin
        push_attention_layer();
      end else if ($urandom_range(5) == 0) begin
        push_roi_layer();
      end else begin
        push_job(random_job());
      end
    end
    while ((jobs_q.size() != 0) || (expect_q.size() != 0) || (queue_q.size() != 0)
           || (flight_q.size() != 0) || (free_q.size() != 0)) begin
      @(negedge clk);
      if ($urandom_range(999) == 0) begin
        queue_limit = $urandom_range(600, 1);
        pop_percent = $urandom_range(100, 30);
      end
      drive();
      @(posedge clk);
      edge_commit();
    end
  endtask

  task automatic flush();
    entry_pushed   = 1'b0;
    last_pass_unit = 1'b1;
    jobs_q.delete();
    expect_q.delete();
    queue_q.delete();
    flight_q.delete();
    free_q.delete();
    ref_sets_q.delete();
    ref_stream_q.delete();
    cmd_valid = 1'b0;
    cmd_taken = 1'b0;
    step_ready = 1'b0;
    pass_pop = 1'b0;
    swap = 1'b0;
    pop_now = 1'b0;
  endtask

  // Runs jobs until a given number have been accepted, then stops in mid-traffic.
  task automatic run_until(int jobs, int stop_at);
    fork
      run(jobs);
      begin
        while (accepted < stop_at) begin
          @(posedge clk);
        end
        @(negedge clk);
      end
    join_any
    disable fork;
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    cmd = '0;
    rd_data = '0;
    ref_req_ready = 1'b1;
    ref_valid = 1'b0;
    ref_point = '0;
    ref_percent = 80;
    ref_requests_seen = 0;
    ref_request_errors = 0;
    attn_layers = 0;
    full_rate = 1'b0;
    attn_running = 1'b0;
    attn_bubbles = 0;
    attn_full_steps = 0;
    attn_ties = 0;
    roi_pair_row = 0;
    roi_running = 1'b0;
    roi_bubbles = 0;
    roi_full_steps = 0;
    accepted = 0;
    tb_entries = '0;
    entry_pushed = 1'b0;
    foreach (codebook_jobs[k]) begin
      codebook_jobs[k] = 0;
    end
    depthwise_codebook_jobs = 0;
    codebook_after_plain = 0;
    plain_after_codebook = 0;
    codebook_changes_in_flight = 0;
    last_pass_codebook = CodebookPlain;
    last_pass_unit = 1'b1;
    last_codebook_compute = -1;
    pass16_running = 1'b0;
    pass16_started = 1'b0;
    pass16_waits = 0;
    pass16_passes = 0;
    one_pixel_jobs = 0;
    odd_group_jobs = 0;
    weight_waits = 0;
    queue_limit = 512;
    pop_percent = 80;
    foreach (kind_jobs[k]) begin
      kind_jobs[k] = 0;
    end
    foreach (shadow[r]) begin
      shadow[r] = '0;
      active[r] = '0;
    end
    flush();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // traffic, a clear of every engine in mid-traffic, traffic again from the next cycle
    run_until(Computes, ClearCompute);
    // The walk that was stopped did not drive this cycle. A step already in the array's input
    // register still swaps the block, and nothing leaves the queue during the clear.
    swap = swap_due();
    pass_pop = 1'b0;
    pop_now = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    flush();
    run_until(Computes, ResetCompute);

    // a reset in mid-traffic, then traffic up to the full count
    flush();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run(Computes - accepted);

    // nothing more may come out once the expected stream is done
    drain_cycles = 0;
    repeat (200) begin
      @(negedge clk);
      drive();
      @(posedge clk);
      drain_cycles += int'(step_valid || rd_valid || w_free);
    end
    count("seq.idle_after_last_compute", drain_cycles == 0);

    // attention layers alone, every port ready
    full_rate   = 1'b1;
    queue_limit = 600;
    pop_percent = 100;
    for (int k = 0; k < 8; k++) begin
      push_attention_layer();
    end
    run(0);
    full_rate = 1'b0;
    $display("seq: %0d attention steps at full rate, %0d bubbles inside computes", attn_full_steps,
             attn_bubbles);
    count("seq.attention.full_rate", (attn_bubbles == 0) && (attn_full_steps != 0));

    // ROI layers alone, every port ready
    full_rate = 1'b1;
    for (int k = 0; k < 6; k++) begin
      push_roi_layer();
    end
    run(0);
    full_rate = 1'b0;
    $display("seq: %0d ROI steps at full rate, %0d bubbles inside computes", roi_full_steps,
             roi_bubbles);
    count("seq.roi.full_rate", (roi_bubbles == 0) && (roi_full_steps != 0));

    // 16-pixel passes in every weight mode, every port ready: only the first pass may wait
    full_rate = 1'b1;
    pass16_running = 1'b1;
    for (int k = 0; k < 4; k++) begin
      push_job(random_job(KindConvInt8, int'(CodebookPlain), 1'b1));
      push_job(random_job(KindConvInt4, -1, 1'b1));
      push_job(random_job(KindMatmul, int'(CodebookIndex4), 1'b1));
      push_job(random_job(KindConvInt8, int'(CodebookIndex2), 1'b1));
      push_job(random_job(KindConvInt8, int'(CodebookIndex4), 1'b1));
      push_job(random_job(KindDepthwise, int'(CodebookIndex2), 1'b1));
      push_job(random_job(KindDepthwise, int'(CodebookPlain), 1'b1));
      push_job(random_job(KindDepthwise, int'(CodebookIndex4), 1'b1));
      push_job(random_job(KindOffsetConv, -1, 1'b1));
      push_job(random_job(KindDeformInt8Pair, int'(CodebookIndex4), 1'b1));
      push_job(random_job(KindDeformInt4, -1, 1'b1));
      push_job(random_job(KindDeformInt8, int'(CodebookIndex2), 1'b1));
    end
    run(0);
    pass16_running = 1'b0;
    full_rate = 1'b0;
    $display("seq: %0d passes of 16 pixels, %0d cycles of weight wait after the first",
             pass16_passes, pass16_waits);
    count("seq.pass16.no_weight_wait", (pass16_waits == 0) && (pass16_passes != 0));
    foreach (roi_case_order[k]) begin
      $display("seq: ROI case %s seen %0d times", roi_case_order[k], roi_cases[roi_case_order[k]]);
    end
    foreach (RoiCases[k]) begin
      count({"seq.roi.case.", RoiCases[k]}, roi_cases.exists(RoiCases[k]));
    end
    count("seq.attention.requests", (ref_request_errors == 0) && (ref_requests_seen != 0));
    $display("seq: %0d attention base positions on a rounding tie", attn_ties);
    count("seq.attention.rounding_ties", attn_ties != 0);
    $display("seq: codebook computes: %0d plain, %0d with 4-bit and %0d with 2-bit indices",
             codebook_jobs[0], codebook_jobs[1], codebook_jobs[2]);
    $display(
        "seq: %0d depthwise codebook computes, %0d codebook passes after plain ones, %0d plain passes after codebook ones, %0d codebook changes in flight",
        depthwise_codebook_jobs, codebook_after_plain, plain_after_codebook,
        codebook_changes_in_flight);
    count("seq.codebook.cases.index4", codebook_jobs[1] != 0);
    count("seq.codebook.cases.index2", codebook_jobs[2] != 0);
    count("seq.codebook.cases.depthwise", depthwise_codebook_jobs != 0);
    count("seq.codebook.cases.after_plain", codebook_after_plain != 0);
    count("seq.codebook.cases.before_plain", plain_after_codebook != 0);
    count("seq.codebook.cases.change_in_flight", codebook_changes_in_flight != 0);

    passed = 0;
    failed = 0;
    foreach (check_order[i]) begin
      if (check_errors[check_order[i]] == 0) begin
        $display("PASS %s (%0d checks)", check_order[i], check_count[check_order[i]]);
        passed++;
      end else begin
        $display("FAIL %s (%0d of %0d checks wrong)", check_order[i], check_errors[check_order[i]],
                 check_count[check_order[i]]);
        failed++;
      end
    end
    foreach (kind_jobs[k]) begin
      $display("seq: %0d computes of kind %s", kind_jobs[k], kind_names[k]);
    end
    $display("seq: %0d one-pixel computes, %0d with an odd INT4 group, %0d cycles of weight wait",
             one_pixel_jobs, odd_group_jobs, weight_waits);
    $display("seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
