module tb_kb_agen;
  import kb_pkg::*;
  import kb_gather_pkg::*;

  localparam int Records = 128;
  localparam int RecordBytes = 48;
  localparam int Taps = 9;
  localparam longint StallLimit = 2000;

  typedef struct {
    kb_sample_t sample;
    kb_gather_line_t    line;
  } expect_t;

  logic                  clk;
  logic                  rst_n;
  logic                  clear;
  logic                  step_valid;
  kb_step_t              step;
  kb_deform_step_t       deform;
  logic                  step_ready;
  logic                  out_valid;
  kb_sample_t            out_sample;
  kb_gather_line_t       out_line;
  logic                  out_ready;
  logic                  dma_valid;
  kb_dma_wr_t            dma_write;
  logic                  vpu_valid;
  kb_ofs_wr_t            vpu_write;
  logic                  o_free;
  logic                  o_free_half;
  kb_attn_step_t         attn;
  logic                  ref_req_valid;
  kb_ref_request_t       ref_req;
  logic                  ref_req_ready;
  logic                  ref_valid;
  kb_ref_point_t         ref_point;
  logic                  ref_ready;

  logic            [7:0] record_byte   [Records] [RecordBytes];

  // attention: the two halves of the offset buffer, reference points expected on the stream,
  // record writes waiting for the port and requests waiting to be taken
  typedef struct {
    int width;
    int height;
    int window_x;
    int window_y;
    int window_w;
    int window_h;
    int spad_base;
    logic [LineAddrW-1:0] line_base;
    logic [StrideW-1:0] row_stride;
    logic [StrideW-1:0] group_stride;
  } level_t;

  typedef struct {
    int addr;
    bit half;
    logic [OfsWordW-1:0] data;
  } rec_write_t;

  logic [OfsWordW-1:0]   half_word     [2] [OfsWords/2];
  kb_ref_point_t         ref_expected  [$];
  rec_write_t            rec_writes    [$];
  kb_ref_request_t       ref_requests  [$];
  bit                    rec_writing;
  int                    ref_percent;
  int                    ref_taken;
  int                    o_free_half_errors;
  bit                    o_free_half_expected[$];
  int                    attn_integers;
  int                    attn_outside;
  int                    attn_empty;
  int                    attn_step_stalls;
  int                    ref_gaps;
  int                    ref_left_in_request[$];
  longint                ref_last_take;
  expect_t               expected      [      $];
  longint                cycle;
  longint                last_progress;
  int                    errors;
  int                    o_done_steps;
  int                    o_free_pulses;
  int                    misses;
  int                    hits;
  int                    pads;
  int                    integers;
  int                    ready_percent;
  int                    passed;
  int                    failed;

  kb_agen u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .seq_agen_step_valid_i     (step_valid),
      .seq_agen_step_i           (step),
      .seq_agen_deform_i         (deform),
      .seq_agen_attn_i           (attn),
      .seq_agen_step_ready_o     (step_ready),
      .seq_agen_ref_req_valid_i  (ref_req_valid),
      .seq_agen_ref_req_i        (ref_req),
      .seq_agen_ref_req_ready_o  (ref_req_ready),
      .agen_seq_ref_valid_o      (ref_valid),
      .agen_seq_ref_o            (ref_point),
      .agen_seq_ref_ready_i      (ref_ready),
      .agen_gather_sample_valid_o(out_valid),
      .agen_gather_sample_o      (out_sample),
      .agen_gather_line_o        (out_line),
      .agen_gather_sample_ready_i(out_ready),
      .dma_spad_wr_valid_i       (dma_valid),
      .dma_spad_wr_i             (dma_write),
      .vpu_agen_ofs_wr_valid_i   (vpu_valid),
      .vpu_agen_ofs_wr_i         (vpu_write),
      .agen_cmd_o_free_o         (o_free),
      .agen_cmd_o_free_half_o    (o_free_half)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle watchdog, so a hang fails the test
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in 2_000_000 cycles");
  end

  function automatic void fail(string message);
    if (errors < 20) $display("  error at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic int signed_half(int record, int index);
    logic signed [15:0] value;
    value = {record_byte[record][index+1], record_byte[record][index]};
    return int'(value);
  endfunction

  // floor division by 64, written without shifts
  function automatic int floor64(int value);
    return (value >= 0) ? value / 64 : -((-value + 63) / 64);
  endfunction

  // bank {y[0], x[0] xor g[0]} and word g * plane + (y / 2) * half_width + x / 2 of the window
  function automatic kb_act_lane_t window_lane(int wy, int wx, int group, int half_width,
                                               int plane);
    kb_act_lane_t lane;
    lane.en   = 1'b0;
    lane.bank = {wy[0], wx[0] ^ group[0]};
    lane.addr = ActAddrW'(group * plane + ((wy & 'h1ff) / 2) * half_width + (wx & 'h1ff) / 2);
    return lane;
  endfunction

  // standard step: the pixel at its integer position, or the pad value outside the image
  function automatic expect_t integer_reference(kb_step_t s);
    expect_t e;
    bit in_image_pos;
    int wy;
    int wx;
    in_image_pos = (int'(s.pos_y) >= 0) && (int'(s.pos_y) < int'(s.in_h)) && (int'(s.pos_x) >= 0)
        && (int'(s.pos_x) < int'(s.in_w));
    wy = int'(s.pos_y) - int'(s.window_y);
    wx = int'(s.pos_x) - int'(s.window_x);
    e.sample = '0;
    e.line = '0;
    e.sample.tag = s.tag;
    e.sample.lane[0] = window_lane(wy, wx, int'(s.group), int'(s.half_width), int'(s.plane));
    e.sample.lane[0].en = in_image_pos;
    e.sample.lane[1] = window_lane(wy, wx, int'(s.group) + 1, int'(s.half_width), int'(s.plane));
    e.sample.lane[1].en = in_image_pos && s.int4 && !s.second_absent;
    e.sample.corner_valid = {2'b00, e.sample.lane[1].en, in_image_pos};
    e.sample.integer_pos = 1'b1;
    e.sample.int4 = s.int4;
    e.sample.pad = !in_image_pos;
    e.sample.pad_value = s.pad_value;
    e.sample.hit = 1'b1;
    return e;
  endfunction

  // deformable step, from the arithmetic of the deformable convolution; replay steps and absent
  // groups read no record and sample nothing
  function automatic expect_t deform_reference(kb_step_t s, kb_deform_step_t d);
    expect_t e;
    bit plain;
    int record;
    int dy;
    int dx;
    int fine_y;
    int fine_x;
    int y0;
    int x0;
    int fy;
    int fx;
    int weight[4];
    bit valid[4];
    bit in_image[4];
    bit hit;
    bit any;
    plain = s.tag.replay || s.second_absent;
    record = int'(s.tag.pixel) * (1 << d.offset_groups_log2) + int'(d.ofs_group);
    dy = plain ? 0 : signed_half(record, 4 * int'(s.tap));
    dx = plain ? 0 : signed_half(record, 4 * int'(s.tap) + 2);
    fine_y = 64 * int'(s.pos_y) + dy;
    fine_x = 64 * int'(s.pos_x) + dx;
    y0 = floor64(fine_y);
    x0 = floor64(fine_x);
    fy = fine_y - 64 * y0;
    fx = fine_x - 64 * x0;
    weight[0] = (64 - fx) * (64 - fy);
    weight[1] = fx * (64 - fy);
    weight[2] = (64 - fx) * fy;
    weight[3] = fx * fy;
    hit = 1'b1;
    any = 1'b0;
    e.sample = '0;
    for (int c = 0; c < 4; c++) begin
      int y = y0 + c / 2;
      int x = x0 + c % 2;
      int wy = y - int'(s.window_y);
      int wx = x - int'(s.window_x);
      in_image[c] = !plain && (y >= 0) && (y < int'(s.in_h)) && (x >= 0) && (x < int'(s.in_w));
      valid[c] = in_image[c] && (weight[c] != 0);
      any = any || valid[c];
      if (valid[c] && !((wy >= 0) && (wy < int'(d.window_h)) && (wx >= 0)
                        && (wx < int'(d.window_w)))) begin
        hit = 1'b0;
      end
      e.sample.lane[c] = window_lane(wy, wx, int'(s.group), int'(s.half_width), int'(s.plane));
      e.sample.corner_valid[c] = valid[c];
      e.line.in_image[c] = in_image[c];
    end
    for (int c = 0; c < 4; c++) begin
      e.sample.lane[c].en = hit && valid[c];
    end
    e.sample.tag = s.tag;
    e.sample.frac_y = FracW'(fy);
    e.sample.frac_x = FracW'(fx);
    e.sample.mask = plain ? 8'd0 : record_byte[record][36+int'(s.tap)];
    e.sample.mask_en = s.mask_en;
    e.sample.integer_pos = (fx == 0) && (fy == 0);
    e.sample.pad = !any;
    e.sample.hit = hit || !any;
    e.line.y0 = CoordW'(y0);
    e.line.x0 = CoordW'(x0);
    e.line.group = s.group;
    e.line.in_base = d.in_base;
    e.line.row_stride = d.in_row_stride;
    e.line.group_stride = d.in_group_stride;
    return e;
  endfunction

  // output check, one step per rising edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n && !clear) begin
      if (o_free) o_free_pulses++;
      if (out_valid && out_ready) begin
        expect_t e;
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail("sample without a step");
        end else begin
          e = expected.pop_front();
          if (out_sample !== e.sample) begin
            fail($sformatf(
                 "pixel %0d: sample %p, expected %p", e.sample.tag.pixel, out_sample, e.sample));
          end
          if (out_line !== e.line) begin
            fail($sformatf("pixel %0d: line %p, expected %p", e.sample.tag.pixel, out_line, e.line
                 ));
          end
          if (e.sample.integer_pos && e.line == '0) integers++;
          else if (e.sample.pad) pads++;
          else if (e.sample.hit) hits++;
          else misses++;
        end
      end
      out_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // reference stream and record writes, driven on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      ref_ready = ($urandom_range(99) < ref_percent);
      ref_req_valid = (ref_requests.size() != 0);
      if (ref_requests.size() != 0) ref_req = ref_requests[0];
      if (rec_writes.size() != 0 && ($urandom_range(2) != 0)) begin
        rec_writing = 1'b1;
        dma_valid = 1'b1;
        dma_write = '0;
        dma_write.dst = DstRec;
        dma_write.bank = ActBankW'(rec_writes[0].half);
        dma_write.addr = 11'(rec_writes[0].addr);
        dma_write.data = {$urandom(), $urandom(), $urandom(), $urandom(), rec_writes[0].data};
      end else if (rec_writing) begin
        rec_writing = 1'b0;
        dma_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (rec_writing && dma_valid) begin
        void'(rec_writes.pop_front());
      end
      if (ref_req_valid && ref_req_ready && ref_requests.size() != 0) begin
        void'(ref_requests.pop_front());
      end
      if (step_valid && step.tag.attn && !step_ready) attn_step_stalls++;
      // A reference point that follows another of its request a cycle later is on time.
      if (ref_valid && ref_ready) begin
        if (ref_left_in_request.size() != 0) begin
          if (ref_left_in_request[0] < 0) begin
            ref_left_in_request[0] = -ref_left_in_request[0];
          end else if (cycle != ref_last_take + 1) begin
            ref_gaps++;
          end
          ref_left_in_request[0]--;
          if (ref_left_in_request[0] == 0) void'(ref_left_in_request.pop_front());
        end
        ref_last_take = cycle;
        ref_taken++;
        if (ref_expected.size() == 0) begin
          fail("reference point without a request");
        end else if (ref_point !== ref_expected[0]) begin
          fail($sformatf("reference point %p, expected %p", ref_point, ref_expected[0]));
          void'(ref_expected.pop_front());
        end else begin
          void'(ref_expected.pop_front());
        end
      end
      if (o_free && o_free_half_expected.size() != 0) begin
        if (o_free_half !== o_free_half_expected.pop_front()) o_free_half_errors++;
      end
    end
  end

  function automatic logic [OfsWordW-1:0] model_word(int record, int word);
    logic [OfsWordW-1:0] data;
    for (int b = 0; b < 16; b++) data[8*b+:8] = record_byte[record][16*word+b];
    return data;
  endfunction

  // one write into the buffer: the DMA writes whole words, the post-processor 4-byte lanes
  task automatic write_word(bit from_vpu, int addr, logic [OfsWordW-1:0] data, logic [3:0] strobe);
    @(negedge clk);
    if (from_vpu) begin
      vpu_valid = 1'b1;
      vpu_write.addr = OfsAddrW'(addr);
      vpu_write.data = data;
      vpu_write.strobe = strobe;
    end else begin
      dma_valid = 1'b1;
      dma_write = '0;
      dma_write.dst = DstOfs;
      dma_write.addr = 11'(addr);
      dma_write.data = {$urandom(), $urandom(), $urandom(), $urandom(), data};
    end
    @(negedge clk);
    vpu_valid = 1'b0;
    dma_valid = 1'b0;
  endtask

  // Record r is written at words 4r to 4r + 2. Post-processor writes come in random lane pieces
  // with garbage in the lanes they leave out.
  task automatic write_record(int record, bit from_vpu);
    for (int w = 0; w < 3; w++) begin
      if (from_vpu) begin
        logic [3:0] left;
        logic [3:0] strobe;
        logic [OfsWordW-1:0] data;
        left = 4'hf;
        while (left != '0) begin
          strobe = 4'($urandom()) & left;
          data   = {$urandom(), $urandom(), $urandom(), $urandom()};
          for (int l = 0; l < 4; l++) begin
            if (strobe[l]) data[32*l+:32] = model_word(record, w) [32*l+:32];
          end
          if (strobe != '0) write_word(1'b1, 4 * record + w, data, strobe);
          left &= ~strobe;
        end
      end else begin
        write_word(1'b0, 4 * record + w, model_word(record, w), 4'hf);
      end
    end
  endtask

  task automatic set_offset(int record, int tap, int dy, int dx, int mask);
    record_byte[record][4*tap]   = 8'(dy);
    record_byte[record][4*tap+1] = 8'(dy >> 8);
    record_byte[record][4*tap+2] = 8'(dx);
    record_byte[record][4*tap+3] = 8'(dx >> 8);
    record_byte[record][36+tap]  = 8'(mask);
  endtask

  // records with offsets of up to about six pixels and some at the format's limits
  task automatic fill_records();
    for (int r = 0; r < Records; r++) begin
      for (int b = 0; b < RecordBytes; b++) record_byte[r][b] = 8'($urandom());
      for (int b = 45; b < RecordBytes; b++) record_byte[r][b] = 8'd0;
      for (int t = 0; t < Taps; t++) begin
        int value[2];
        for (int h = 0; h < 2; h++) begin
          case ($urandom_range(
              9
          ))
            0: value[h] = 0;
            1: value[h] = 64 * ($urandom_range(12) - 6);
            2: value[h] = ($urandom_range(1) == 1) ? 32767 : -32768;
            default: value[h] = $urandom_range(800) - 400;
          endcase
        end
        set_offset(r, t, value[0], value[1], int'(record_byte[r][36+t]));
      end
      write_record(r, $urandom_range(1) == 0);
    end
  endtask

  function automatic void random_step(int index, int count, bit deformable, output kb_step_t s,
                                      output kb_deform_step_t d);
    int groups_log2;
    groups_log2 = $urandom_range(2);
    s = '0;
    d = '0;
    s.deform = deformable;
    s.tag.pixel = PixelW'($urandom_range((Records >> groups_log2) - 1));
    s.tag.a_buffer = 1'($urandom_range(1));
    s.tag.pass_start = ($urandom_range(15) == 0);
    s.tag.instr_last = (index == count - 1);
    s.tag.replay = deformable && ($urandom_range(9) == 0);
    s.tag.stage_low = deformable && ($urandom_range(3) == 0);
    s.tap = TapW'($urandom_range(8));
    s.group = GroupW'($urandom_range(5));
    s.int4 = !deformable && ($urandom_range(1) == 1);
    s.second_absent = ($urandom_range(7) == 0);
    s.mask_en = deformable && ($urandom_range(1) == 1);
    s.pad_value = deformable ? 8'd0 : 8'($urandom());
    s.in_h = DimW'($urandom_range(40, 6));
    s.in_w = DimW'($urandom_range(40, 6));
    s.pos_y = PosW'($urandom_range(int'(s.in_h) + 6) - 3);
    s.pos_x = PosW'($urandom_range(int'(s.in_w) + 6) - 3);
    s.window_y = PosW'(int'(s.pos_y) - $urandom_range(8));
    s.window_x = PosW'(int'(s.pos_x) - $urandom_range(8));
    s.half_width = HalfWidthW'($urandom_range(12, 1));
    s.plane = PlaneW'(int'(s.half_width) * $urandom_range(12, 1));
    d.offset_groups_log2 = 2'(groups_log2);
    d.ofs_group = 2'($urandom_range((1 << groups_log2) - 1));
    d.o_done = deformable && (index == count - 1);
    d.window_h = HalfWidthW'($urandom_range(16, 1));
    d.window_w = HalfWidthW'($urandom_range(16, 1));
    d.in_base = LineAddrW'({$urandom(), $urandom()});
    d.in_row_stride = StrideW'($urandom());
    d.in_group_stride = StrideW'($urandom());
  endfunction

  // Integer positions outside the window are not valid steps, so they are moved in_image_pos.
  function automatic void fit_integer(ref kb_step_t s);
    if ((int'(s.pos_y) >= 0) && (int'(s.pos_y) < int'(s.in_h)) && (int'(s.pos_x) >= 0)
        && (int'(s.pos_x) < int'(s.in_w))) begin
      s.half_width = HalfWidthW'((int'(s.pos_x) - int'(s.window_x)) / 2 + 1);
      s.plane = PlaneW'(int'(s.half_width) * ((int'(s.pos_y) - int'(s.window_y)) / 2 + 1)
          * $urandom_range(3, 1));
    end
  endfunction

  task automatic send_step(kb_step_t s, kb_deform_step_t d, bit rewrite);
    expected.push_back(s.deform ? deform_reference(s, d) : integer_reference(s));
    if (d.o_done) o_done_steps++;
    @(negedge clk);
    dma_valid = 1'b0;
    step_valid = 1'b1;
    step = s;
    deform = d;
    if (rewrite && ($urandom_range(3) == 0)) begin
      int r = $urandom_range(Records - 1);
      int w = $urandom_range(2);
      dma_valid = 1'b1;
      dma_write = '0;
      dma_write.dst = DstOfs;
      dma_write.addr = 11'(4 * r + w);
      dma_write.data[OfsWordW-1:0] = model_word(r, w);
    end
    #0.1;
    while (!step_ready) begin
      @(negedge clk);
      dma_valid = 1'b0;
      #0.1;
    end
  endtask

  task automatic finish_steps(string name, int count);
    @(negedge clk);
    dma_valid = 1'b0;
    step_valid = 1'b0;
    last_progress = cycle;
    while (expected.size() > 0 && cycle - last_progress < StallLimit) @(posedge clk);
    repeat (4) @(posedge clk);
    if (expected.size() > 0) fail($sformatf("%0d samples missing", expected.size()));
    if (o_free_pulses != o_done_steps) begin
      fail($sformatf("%0d O releases for %0d last steps", o_free_pulses, o_done_steps));
    end
    if (errors == 0) begin
      $display("PASS %s (%0d steps: %0d standard, %0d hits, %0d misses, %0d without corners)",
               name, count, integers, hits, misses, pads);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
      failed++;
    end
    errors = 0;
    hits = 0;
    misses = 0;
    pads = 0;
    integers = 0;
    o_done_steps = 0;
    o_free_pulses = 0;
  endtask

  // random steps with output stalls; mixed runs switch between standard and deformable blocks
  task automatic run_steps(string name, int count, int ready_p, bit rewrite, bit mixed);
    kb_step_t s;
    kb_deform_step_t d;
    bit deformable;
    ready_percent = ready_p;
    deformable = 1'b1;
    for (int n = 0; n < count; n++) begin
      if (mixed && ($urandom_range(40) == 0)) deformable = !deformable;
      random_step(n, count, deformable, s, d);
      if (!deformable) fit_integer(s);
      send_step(s, d, rewrite);
    end
    finish_steps(name, count);
  endtask

  // one deformable step of pixel 0, group 0, tap 4, with offsets placed by hand
  function automatic void edge_step(int pos_y, int pos_x, int in_h, int in_w, output kb_step_t s,
                                    output kb_deform_step_t d);
    s = '0;
    d = '0;
    s.deform = 1'b1;
    s.tap = TapW'(4);
    s.mask_en = 1'b1;
    s.pos_y = PosW'(pos_y);
    s.pos_x = PosW'(pos_x);
    s.in_h = DimW'(in_h);
    s.in_w = DimW'(in_w);
    s.window_y = PosW'(-2);
    s.window_x = PosW'(-2);
    s.half_width = HalfWidthW'(8);
    s.plane = PlaneW'(64);
    d.window_h = HalfWidthW'(in_h + 4);
    d.window_w = HalfWidthW'(in_w + 4);
  endfunction

  // image edges: zero fraction at x = W - 1 and y = H - 1, positions between -1 and 0
  task automatic run_edges();
    kb_step_t s;
    kb_deform_step_t d;
    int cases[6][5];
    ready_percent = 100;
    // dy, dx, pos_y, pos_x on a 9 x 8 image, and the corners worked out by hand
    cases = '{
        '{0, 64, 3, 6, 'b0001},  // x = W - 1 exactly, by a whole-pixel offset
        '{20, 0, 3, 7, 'b0101},  // x = W - 1 with a zero fraction in x
        '{-32, -32, 0, 0, 'b1000},  // -1 < x < 0 and -1 < y < 0
        '{-1, 17, 0, 2, 'b1100},  // y just below 0
        '{64, 5, 7, 2, 'b0011},  // y = H - 1 exactly
        '{0, -63, 4, 0, 'b0010}  // x just above -1
    };
    for (int k = 0; k < 6; k++) begin
      set_offset(0, 4, cases[k][0], cases[k][1], 200);
      write_record(0, 1'b1);
      edge_step(cases[k][2], cases[k][3], 9, 8, s, d);
      if (deform_reference(s, d).sample.corner_valid != 4'(cases[k][4])) begin
        fail($sformatf(
             "edge case %0d: the reference gives corners %b",
             k,
             deform_reference(
                 s, d
             ).sample.corner_valid
             ));
      end
      send_step(s, d, 1'b0);
      finish_steps($sformatf("agen.edge_%0d", k), 1);
    end
  endtask

  // attention point, from the arithmetic of attention sampling: every point is blended with
  // its weight, corners outside the level are zero and the window decides hit or miss
  function automatic expect_t attn_reference(kb_step_t s, kb_deform_step_t d, kb_attn_step_t a,
                                             int dy, int dx, int weight_a);
    expect_t e;
    int fine_y;
    int fine_x;
    int y0;
    int x0;
    int fy;
    int fx;
    int weight[4];
    bit valid[4];
    bit in_image[4];
    bit hit;
    fine_y = int'(a.base_y) + dy;
    fine_x = int'(a.base_x) + dx;
    y0 = floor64(fine_y);
    x0 = floor64(fine_x);
    fy = fine_y - 64 * y0;
    fx = fine_x - 64 * x0;
    weight[0] = (64 - fx) * (64 - fy);
    weight[1] = fx * (64 - fy);
    weight[2] = (64 - fx) * fy;
    weight[3] = fx * fy;
    hit = 1'b1;
    e.sample = '0;
    e.line = '0;
    for (int c = 0; c < 4; c++) begin
      int y = y0 + c / 2;
      int x = x0 + c % 2;
      int wy = y - int'(s.window_y);
      int wx = x - int'(s.window_x);
      in_image[c] = (y >= 0) && (y < int'(s.in_h)) && (x >= 0) && (x < int'(s.in_w));
      valid[c] = in_image[c] && (weight[c] != 0);
      if (valid[c] && !((wy >= 0) && (wy < int'(d.window_h)) && (wx >= 0)
                        && (wx < int'(d.window_w)))) begin
        hit = 1'b0;
      end
      e.sample.lane[c] = window_lane(wy, wx, int'(a.load_group_odd), int'(s.half_width), 0);
      e.sample.lane[c].addr = e.sample.lane[c].addr + ActAddrW'(a.spad_base);
      e.sample.corner_valid[c] = valid[c];
      e.line.in_image[c] = in_image[c];
    end
    for (int c = 0; c < 4; c++) begin
      e.sample.lane[c].en = hit && valid[c];
    end
    e.sample.tag = s.tag;
    e.sample.frac_y = FracW'(fy);
    e.sample.frac_x = FracW'(fx);
    e.sample.mask = 8'(weight_a);
    e.sample.mask_en = 1'b1;
    e.sample.hit = hit;
    e.line.y0 = CoordW'(y0);
    e.line.x0 = CoordW'(x0);
    e.line.group = s.group;
    e.line.in_base = d.in_base;
    e.line.row_stride = d.in_row_stride;
    e.line.group_stride = d.in_group_stride;
    if (in_image[0] || in_image[1] || in_image[2] || in_image[3]) begin
      if ((fx == 0) && (fy == 0)) attn_integers++;
    end else begin
      attn_outside++;
    end
    return e;
  endfunction

  function automatic level_t random_level(bit empty);
    level_t v;
    v.width = $urandom_range(60, 1);
    v.height = $urandom_range(60, 1);
    if (empty) begin
      v.window_x = 0;
      v.window_y = 0;
      v.window_w = 0;
      v.window_h = 0;
    end else begin
      v.window_x = $urandom_range(v.width - 1);
      v.window_y = $urandom_range(v.height - 1);
      v.window_w = $urandom_range(v.width - v.window_x, 1);
      v.window_h = $urandom_range(v.height - v.window_y, 1);
    end
    v.spad_base = $urandom_range(700);
    v.line_base = LineAddrW'({$urandom(), $urandom()});
    v.row_stride = StrideW'($urandom());
    v.group_stride = StrideW'($urandom());
    return v;
  endfunction

  // One tile on one half: its records and reference points are written while the previous
  // tile samples, then the tile's points are stepped query by query, level by level.
  task automatic run_attention(string name, int tiles, int ready_p, int ref_p, int empty_p);
    level_t levels[4];
    int levels_n;
    int points_n;
    int queries;
    int ref_word;
    int refs[2][$];
    int point_offset[$][3];
    int tile_points[2][$][3];
    int tile_queries[2];
    int tile_levels[2];
    int tile_ppl[2];
    int tile_refword[2];
    int total;
    ready_percent = ready_p;
    ref_percent = ref_p;
    attn_integers = 0;
    attn_outside = 0;
    attn_empty = 0;
    attn_step_stalls = 0;
    ref_gaps = 0;
    o_free_half_errors = 0;
    total = 0;
    for (int t = 0; t < tiles + 1; t++) begin
      bit half;
      half = t[0];
      // the next tile's contents into the other half, once its previous reader is done
      if (t < tiles) begin
        levels_n = $urandom_range(4, 1);
        points_n = $urandom_range(4, 1);
        queries = $urandom_range(($urandom_range(3) == 0) ? 128 : 12, 1);
        while ((queries * levels_n * points_n + 1) / 2 + (queries + 3) / 4 > OfsWords / 2) begin
          queries = queries / 2;
        end
        ref_word = (queries * levels_n * points_n + 1) / 2;
        tile_queries[half] = queries;
        tile_levels[half] = levels_n;
        tile_ppl[half] = points_n;
        tile_refword[half] = ref_word;
        tile_points[half].delete();
        refs[half].delete();
        for (int n = 0; n < queries * levels_n * points_n; n++) begin
          int dy;
          int dx;
          case ($urandom_range(7))
            0: begin
              dy = 0;
              dx = 0;
            end
            2: begin
              dy = 64 * ($urandom_range(6) - 3);
              dx = 64 * ($urandom_range(6) - 3);
            end
            1: begin
              dy = ($urandom_range(1) == 1) ? 32767 : -32768;
              dx = $urandom_range(65535) - 32768;
            end
            default: begin
              dy = $urandom_range(512) - 256;
              dx = $urandom_range(512) - 256;
            end
          endcase
          tile_points[half].push_back('{dy, dx, $urandom_range(255)});
        end
        // Reference points of one half, at a pixel centre of every odd level size.
        for (int q = 0; q < queries; q++) begin
          refs[half].push_back(($urandom_range(3) == 0) ? 32'h8000_8000 : $urandom());
        end
        // words in the half: records from word 0, reference points from ref_word
        for (int w = 0; w < ref_word; w++) begin
          logic [OfsWordW-1:0] data;
          data = {$urandom(), $urandom(), $urandom(), $urandom()};
          for (int k = 0; k < 2; k++) begin
            if (2 * w + k < queries * levels_n * points_n) begin
              data[64*k+:16] = 16'(tile_points[half][2*w+k][0]);
              data[64*k+16+:16] = 16'(tile_points[half][2*w+k][1]);
              data[64*k+32+:8] = 8'(tile_points[half][2*w+k][2]);
            end
          end
          half_word[half][w] = data;
        end
        for (int w = 0; w < (queries + 3) / 4; w++) begin
          logic [OfsWordW-1:0] data;
          data = {$urandom(), $urandom(), $urandom(), $urandom()};
          for (int k = 0; k < 4 && 4 * w + k < queries; k++) begin
            data[32*k+:32] = 32'(refs[half][4*w+k]);
          end
          half_word[half][ref_word+w] = data;
        end
        // The half's previous tile must have taken its reference points and freed it, and the
        // tile sampled next must be complete in its own half.
        while (ref_expected.size() > 0 || rec_writes.size() > 0) @(posedge clk);
        repeat (2) @(posedge clk);
        for (int w = 0; w < ref_word + (queries + 3) / 4; w++) begin
          rec_writes.push_back('{addr: w, half: half, data: half_word[half][w]});
        end
        if (t == 0) begin
          while (rec_writes.size() > 0) @(posedge clk);
          continue;
        end
      end
      // the tile before it samples now, from the other half
      begin
        bit h;
        int n;
        h = !half;
        while (rec_writes.size() > 0 && t == tiles) @(posedge clk);
        for (int l = 0; l < tile_levels[h]; l++) begin
          levels[l] = random_level($urandom_range(99) < empty_p);
          attn_empty += int'(levels[l].window_w == 0);
        end
        ref_requests.push_back('{o_half: h, word: OfsHalfAddrW'(tile_refword[h]),
                                 queries: 8'(tile_queries[h])});
        for (int q = 0; q < tile_queries[h]; q++) begin
          ref_expected.push_back(kb_ref_point_t'(refs[h][q]));
        end
        ref_left_in_request.push_back(-tile_queries[h]);
        n = 0;
        for (int q = 0; q < tile_queries[h]; q++) begin
          for (int l = 0; l < tile_levels[h]; l++) begin
            int rx;
            int ry;
            rx = refs[h][q] & 'hffff;
            ry = (refs[h][q] >> 16) & 'hffff;
            for (int p = 0; p < tile_ppl[h]; p++) begin
              kb_step_t s;
              kb_deform_step_t d;
              kb_attn_step_t a;
              bit last;
              last = (q == tile_queries[h] - 1) && (l == tile_levels[h] - 1)
                  && (p == tile_ppl[h] - 1);
              s = '0;
              d = '0;
              a = '0;
              s.tag.pixel = PixelW'(q);
              s.tag.attn = 1'b1;
              s.tag.point_last = (l == tile_levels[h] - 1) && (p == tile_ppl[h] - 1);
              s.tag.pass_start = s.tag.point_last && (q == 0);
              s.tag.first_pass = 1'b1;
              s.tag.instr_last = last;
              s.tag.a_buffer = 1'(t);
              s.tag.acc_map_low = (tile_levels[h] * tile_ppl[h] > 1);
              s.deform = 1'b1;
              s.mask_en = 1'b1;
              s.group = GroupW'($urandom_range(15));
              s.window_y = PosW'(levels[l].window_y);
              s.window_x = PosW'(levels[l].window_x);
              s.in_h = DimW'(levels[l].height);
              s.in_w = DimW'(levels[l].width);
              s.half_width = HalfWidthW'((levels[l].window_w + 1) / 2);
              s.plane = PlaneW'(levels[l].spad_base);
              d.o_done = last;
              d.window_h = HalfWidthW'(levels[l].window_h);
              d.window_w = HalfWidthW'(levels[l].window_w);
              d.in_base = levels[l].line_base;
              d.in_row_stride = levels[l].row_stride;
              d.in_group_stride = levels[l].group_stride;
              a.level = AttnLevelW'(l);
              a.point = AttnPointW'(p);
              a.o_half = h;
              a.spad_base = ActAddrW'(levels[l].spad_base);
              a.record = (OfsHalfAddrW + 1)'(n);
              a.base_y = AttnPosW'(((ry * levels[l].height) >> 10) - 32);
              a.base_x = AttnPosW'(((rx * levels[l].width) >> 10) - 32);
              expected.push_back(attn_reference(s, d, a, tile_points[h][n][0],
                                                tile_points[h][n][1], tile_points[h][n][2]));
              if (last) begin
                o_done_steps++;
                o_free_half_expected.push_back(h);
              end
              @(negedge clk);
              step_valid = 1'b1;
              step = s;
              deform = d;
              attn = a;
              #0.1;
              while (!step_ready) begin
                @(negedge clk);
                #0.1;
              end
              n++;
              total++;
            end
          end
        end
        @(negedge clk);
        step_valid = 1'b0;
        attn = '0;
      end
    end
    last_progress = cycle;
    while (ref_expected.size() > 0 && cycle - last_progress < StallLimit) @(posedge clk);
    if (ref_expected.size() > 0) fail($sformatf("%0d reference points missing", ref_expected.size()));
    if (o_free_half_errors != 0) fail($sformatf("%0d O releases of the wrong half", o_free_half_errors));
    if (ready_p == 100 && attn_step_stalls != 0) begin
      fail($sformatf("%0d attention steps held at full rate", attn_step_stalls));
    end
    if (ref_p == 100 && ref_gaps != 0) begin
      fail($sformatf("%0d gaps in the reference stream at full rate", ref_gaps));
    end
    $display("agen: %s: %0d points at integer positions, %0d outside, %0d empty windows", name,
             attn_integers, attn_outside, attn_empty);
    finish_steps(name, total);
  endtask

  // ROI samples: the sequencer's rounded position with no offset and no record read, the
  // weight 256 / s^2, or no weight for s = 1, and bins past w_r two pixels left of the map
  task automatic run_roi(string name, int steps, int ready_p, int empty_p);
    level_t map;
    int samples_log2;
    int integer_samples;
    int outside_samples;
    int empty_samples;
    ready_percent = ready_p;
    integer_samples = 0;
    outside_samples = 0;
    empty_samples = 0;
    for (int k = 0; k < steps; k++) begin
      kb_step_t s;
      kb_deform_step_t d;
      kb_attn_step_t a;
      expect_t e;
      int pos_y;
      int pos_x;
      if (k % 64 == 0) begin
        map = random_level($urandom_range(99) < empty_p);
        samples_log2 = $urandom_range(2);
      end
      case ($urandom_range(5))
        0: begin
          pos_y = 64 * $urandom_range(map.height - 1);
          pos_x = 64 * $urandom_range(map.width - 1);
        end
        1: begin
          pos_y = -128;
          pos_x = -128;
        end
        2: begin
          pos_y = ($urandom_range(1) == 0) ? -128 : 64 * (map.height + 1);
          pos_x = $urandom_range(64 * (map.width + 3)) - 128;
        end
        default: begin
          pos_y = $urandom_range(64 * (map.height + 3)) - 128;
          pos_x = $urandom_range(64 * (map.width + 3)) - 128;
        end
      endcase
      s = '0;
      d = '0;
      a = '0;
      s.tag.pixel = PixelW'(k % 128);
      s.tag.attn = 1'b1;
      s.tag.roi = 1'b1;
      s.tag.point_last = ($urandom_range(3) == 0);
      s.tag.first_pass = 1'b1;
      s.tag.acc_map_low = (samples_log2 != 0);
      s.tag.query_last_point = s.tag.point_last ? '0 : QueryPointW'((1 << (2 * samples_log2)) - 1);
      s.deform = 1'b1;
      s.mask_en = (samples_log2 != 0);
      s.group = GroupW'($urandom_range(15));
      s.window_y = PosW'(map.window_y);
      s.window_x = PosW'(map.window_x);
      s.in_h = DimW'(map.height);
      s.in_w = DimW'(map.width);
      s.half_width = HalfWidthW'((map.window_w + 1) / 2);
      s.plane = PlaneW'(map.spad_base);
      d.window_h = HalfWidthW'(map.window_h);
      d.window_w = HalfWidthW'(map.window_w);
      d.in_base = map.line_base;
      d.in_row_stride = map.row_stride;
      d.in_group_stride = map.group_stride;
      a.spad_base = ActAddrW'(map.spad_base);
      a.record = (OfsHalfAddrW + 1)'($urandom());
      a.base_y = AttnPosW'(pos_y);
      a.base_x = AttnPosW'(pos_x);
      a.samples_log2 = 2'(samples_log2);
      a.load_group_odd = 1'($urandom_range(1));
      e = attn_reference(s, d, a, 0, 0, (samples_log2 == 0) ? 0 : 256 >> (2 * samples_log2));
      e.sample.mask_en = (samples_log2 != 0);
      integer_samples += int'((pos_y % 64 == 0) && (pos_x % 64 == 0) && (e.line.in_image != '0));
      outside_samples += int'(e.line.in_image == '0);
      empty_samples += int'(map.window_w == 0);
      expected.push_back(e);
      @(negedge clk);
      step_valid = 1'b1;
      step = s;
      deform = d;
      attn = a;
      #0.1;
      while (!step_ready) begin
        @(negedge clk);
        #0.1;
      end
    end
    @(negedge clk);
    step_valid = 1'b0;
    attn = '0;
    $display("agen: %s: %0d samples at integer positions, %0d outside, %0d with an empty window",
             name, integer_samples, outside_samples, empty_samples);
    if (integer_samples == 0 || outside_samples == 0 || empty_samples == 0) begin
      fail($sformatf("%s: a case of the plan was not reached", name));
    end
    finish_steps(name, steps);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("agen: seed %0d", seed);
    cycle = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    hits = 0;
    misses = 0;
    pads = 0;
    integers = 0;
    o_done_steps = 0;
    o_free_pulses = 0;
    clear = 1'b0;
    step_valid = 1'b0;
    step = '0;
    deform = '0;
    attn = '0;
    ref_req_valid = 1'b0;
    ref_req = '0;
    ref_ready = 1'b0;
    dma_valid = 1'b0;
    dma_write = '0;
    vpu_valid = 1'b0;
    vpu_write = '0;
    out_ready = 1'b0;
    ready_percent = 100;
    ref_percent = 100;
    ref_taken = 0;
    rec_writing = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fill_records();
    run_steps("agen.deform_full_rate", 3000, 100, 1'b0, 1'b0);
    run_steps("agen.deform_stalls", 3000, 40, 1'b0, 1'b0);
    run_steps("agen.deform_port_writes", 2000, 60, 1'b1, 1'b0);
    run_steps("agen.mixed_paths", 4000, 70, 1'b1, 1'b1);
    run_edges();
    run_attention("agen.attn_full_rate", 40, 100, 100, 10);
    run_attention("agen.attn_stalls", 40, 50, 40, 10);
    run_attention("agen.attn_empty_windows", 12, 80, 80, 60);
    run_roi("agen.roi_full_rate", 2000, 100, 10);
    run_roi("agen.roi_stalls", 2000, 50, 30);

    $display("agen: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
