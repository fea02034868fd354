module tb_kb_agen_deform;
  import kb_pkg::*;
  import kb_gather_pkg::*;

  localparam int Records = 128;
  localparam int RecordWords = 3;
  localparam longint StallLimit = 2000;

  typedef struct {
    kb_sample_t sample;
    kb_gather_line_t    line;
  } expect_t;

  logic                           clk;
  logic                           rst_n;
  logic                           clear;
  logic                           step_valid;
  kb_step_t                       step;
  kb_deform_step_t                deform;
  logic                           step_ready;
  logic                           out_valid;
  kb_sample_t                     out_sample;
  kb_gather_line_t                out_line;
  logic                           out_ready;
  logic                           dma_valid;
  kb_dma_wr_t                     dma_write;
  logic                           vpu_valid;
  kb_ofs_wr_t                     vpu_write;
  logic                           o_free;

  logic            [OfsWordW-1:0] record_word   [Records] [RecordWords];
  expect_t                        expected      [      $];
  longint                         cycle;
  longint                         last_progress;
  int                             errors;
  int                             o_done_steps;
  int                             o_free_pulses;
  int                             misses;
  int                             hits;
  int                             pads;
  int                             ready_percent;
  int                             passed;
  int                             failed;

  kb_agen_deform u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .seq_agen_step_valid_i     (step_valid),
      .seq_agen_step_i           (step),
      .seq_agen_deform_i         (deform),
      .seq_agen_step_ready_o     (step_ready),
      .agen_gather_sample_valid_o(out_valid),
      .agen_gather_sample_o      (out_sample),
      .agen_gather_line_o        (out_line),
      .agen_gather_sample_ready_i(out_ready),
      .dma_spad_wr_valid_i       (dma_valid),
      .dma_spad_wr_i             (dma_write),
      .vpu_agen_ofs_wr_valid_i   (vpu_valid),
      .vpu_agen_ofs_wr_i         (vpu_write),
      .agen_cmd_o_free_o         (o_free)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle watchdog, so a hang fails the test
  initial begin
    repeat (1_000_000) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in 1_000_000 cycles");
  end

  function automatic void fail(string message);
    if (errors < 20) $display("  error at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic logic [7:0] record_byte(int record, int index);
    return record_word[record][index/16][8*(index%16)+:8];
  endfunction

  function automatic int signed_half(int record, int index);
    logic signed [15:0] value;
    value = {record_byte(record, index + 1), record_byte(record, index)};
    return int'(value);
  endfunction

  // floor division by 64, written without shifts
  function automatic int floor64(int value);
    return (value >= 0) ? value / 64 : -((-value + 63) / 64);
  endfunction

  // reference of one step, from the arithmetic of the deformable convolution
  function automatic expect_t reference(kb_step_t s, kb_deform_step_t d);
    expect_t e;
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
    record = int'(s.tag.pixel) * (1 << d.offset_groups_log2) + int'(d.ofs_group);
    dy = signed_half(record, 4 * int'(s.tap));
    dx = signed_half(record, 4 * int'(s.tap) + 2);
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
      in_image[c] = (y >= 0) && (y < int'(s.in_h)) && (x >= 0) && (x < int'(s.in_w));
      valid[c] = in_image[c] && (weight[c] != 0);
      any = any || valid[c];
      if (valid[c] && !((wy >= 0) && (wy < int'(d.window_h)) && (wx >= 0)
                        && (wx < int'(d.window_w)))) begin
        hit = 1'b0;
      end
      e.sample.lane[c].bank = {wy[0], wx[0] ^ s.group[0]};
      e.sample.lane[c].addr = ActAddrW'(int'(s.group) * int'(s.plane)
          + ((wy & 'h1ff) / 2) * int'(s.half_width) + (wx & 'h1ff) / 2);
      e.sample.corner_valid[c] = valid[c];
      e.line.in_image[c] = in_image[c];
    end
    for (int c = 0; c < 4; c++) begin
      e.sample.lane[c].en = hit && valid[c];
    end
    e.sample.tag = s.tag;
    e.sample.frac_y = FracW'(fy);
    e.sample.frac_x = FracW'(fx);
    e.sample.mask = record_byte(record, 36 + int'(s.tap));
    e.sample.mask_en = s.mask_en;
    e.sample.integer_pos = (fx == 0) && (fy == 0);
    e.sample.pad = !any;
    e.sample.pad_value = s.pad_value;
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
          if (e.sample.pad) pads++;
          else if (e.sample.hit) hits++;
          else misses++;
        end
      end
      out_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  task automatic write_word(bit from_vpu, int addr, logic [OfsWordW-1:0] data);
    @(negedge clk);
    if (from_vpu) begin
      vpu_valid = 1'b1;
      vpu_write.addr = OfsAddrW'(addr);
      vpu_write.data = data;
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

  // records with offsets of up to about six pixels and some at the format's limits
  task automatic fill_records();
    for (int r = 0; r < Records; r++) begin
      for (int w = 0; w < RecordWords; w++) begin
        record_word[r][w] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      for (int t = 0; t < 9; t++) begin
        for (int h = 0; h < 2; h++) begin
          int value;
          int index = 4 * t + 2 * h;
          case ($urandom_range(
              9
          ))
            0: value = 0;
            1: value = 64 * ($urandom_range(12) - 6);
            2: value = ($urandom_range(1) == 1) ? 32767 : -32768;
            default: value = $urandom_range(800) - 400;
          endcase
          record_word[r][index/16][8*(index%16)+:16] = 16'(value);
        end
      end
      for (int w = 0; w < RecordWords; w++) begin
        write_word($urandom_range(3) == 0, 4 * r + w, record_word[r][w]);
      end
      if ($urandom_range(7) == 0) write_word(1'b0, 4 * r + 3, {$urandom(), $urandom(), 64'd0});
    end
  endtask

  function automatic void random_step(int index, int count, output kb_step_t s,
                                      output kb_deform_step_t d);
    int groups_log2;
    groups_log2 = $urandom_range(2);
    s = '0;
    d = '0;
    s.tag.pixel = PixelW'($urandom_range((Records >> groups_log2) - 1));
    s.tag.a_buffer = 1'($urandom_range(1));
    s.tag.instr_last = (index == count - 1);
    s.tap = TapW'($urandom_range(8));
    s.group = GroupW'($urandom_range(5));
    s.mask_en = 1'($urandom_range(1));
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
    d.o_done = (index == count - 1);
    d.window_h = HalfWidthW'($urandom_range(16, 1));
    d.window_w = HalfWidthW'($urandom_range(16, 1));
    d.in_base = LineAddrW'({$urandom(), $urandom()});
    d.in_row_stride = StrideW'($urandom());
    d.in_group_stride = StrideW'($urandom());
  endfunction

  // steps with random output stalls, and rewrites of unchanged words that take the port
  task automatic run_steps(string name, int count, int ready_p, bit rewrite);
    kb_step_t s;
    kb_deform_step_t d;
    ready_percent = ready_p;
    o_done_steps  = 0;
    o_free_pulses = 0;
    for (int n = 0; n < count; n++) begin
      random_step(n, count, s, d);
      expected.push_back(reference(s, d));
      if (d.o_done) o_done_steps++;
      @(negedge clk);
      dma_valid = 1'b0;
      step_valid = 1'b1;
      step = s;
      deform = d;
      if (rewrite && ($urandom_range(3) == 0)) begin
        int r = $urandom_range(Records - 1);
        int w = $urandom_range(RecordWords - 1);
        dma_valid = 1'b1;
        dma_write = '0;
        dma_write.dst = DstOfs;
        dma_write.addr = 11'(4 * r + w);
        dma_write.data[OfsWordW-1:0] = record_word[r][w];
      end
      #0.1;
      while (!step_ready) begin
        @(negedge clk);
        dma_valid = 1'b0;
        #0.1;
      end
    end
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
      $display("PASS %s (%0d steps: %0d hits, %0d misses, %0d outside)", name, count, hits, misses,
               pads);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
      failed++;
    end
    errors = 0;
    hits   = 0;
    misses = 0;
    pads   = 0;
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
    clear = 1'b0;
    step_valid = 1'b0;
    step = '0;
    deform = '0;
    dma_valid = 1'b0;
    dma_write = '0;
    vpu_valid = 1'b0;
    vpu_write = '0;
    out_ready = 1'b0;
    ready_percent = 100;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fill_records();
    run_steps("agen.deform_full_rate", 3000, 100, 1'b0);
    run_steps("agen.deform_stalls", 3000, 40, 1'b0);
    run_steps("agen.deform_port_writes", 2000, 60, 1'b1);

    $display("agen: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
