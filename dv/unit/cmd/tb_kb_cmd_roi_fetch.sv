module tb_kb_cmd_roi_fetch;
  import kb_pkg::*;
  import kb_cmd_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int LatencyMax = 60;
  localparam int TableBase = 'h4_0000;

  typedef struct {
    int slot;
    int index;
    int due;
    int beats_left;
  } read_t;

  // one record as the walker must see it, from the rules of the specification
  typedef struct {
    bit error;
    int window_x;
    int window_y;
    int window_w;
    int window_h;
    int half_width;
    int plane;
    bit empty;
    bit groups_fit;
    int width_bins;
  } expect_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic run;
  logic start;
  logic [RoiIdxW-1:0] start_roi;
  kb_layer_t layer;
  logic read_valid;
  logic [AxiAddrW-1:0] read_addr;
  logic read_slot;
  logic read_ready;
  logic beat_valid;
  logic beat_slot;
  logic [AxiDataW-1:0] beat_data;
  logic rec_valid;
  kb_roi_rec_t rec;
  logic rec_ready;

  kb_roi_desc_t table_q[int];
  read_t reads_q[$];
  int reads_done;
  int highest_read;
  int lowest_read;
  int start_index;
  int ready_percent;
  int pop_percent;
  int slow_index;
  int cycle;
  int errors;
  int checks;
  int passed;
  int failed;
  int popped;
  bit popping;

  kb_cmd_roi_fetch u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cmd_all_clear_i       (clear),
      .sched_roi_run_i       (run),
      .walk_roi_start_i      (start),
      .walk_roi_start_index_i(start_roi),
      .walk_roi_layer_i      (layer),
      .roi_fetch_read_valid_o(read_valid),
      .roi_fetch_read_addr_o (read_addr),
      .roi_fetch_read_slot_o (read_slot),
      .fetch_roi_read_ready_i(read_ready),
      .fetch_roi_beat_valid_i(beat_valid),
      .fetch_roi_beat_slot_i (beat_slot),
      .fetch_roi_beat_data_i (beat_data),
      .roi_walk_valid_o      (rec_valid),
      .roi_walk_rec_o        (rec),
      .walk_roi_ready_i      (rec_ready)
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

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("cmd_roi_fetch: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int ceil_half(int v);
    return (v + 1) / 2;
  endfunction

  function automatic expect_t expected(kb_roi_desc_t r, int map_w, int map_h, int grid_w,
                                       int groups);
    expect_t e;
    int w;
    int h;
    w = int'(r.window_w);
    h = int'(r.window_h);
    e.empty = (w == 0) || (h == 0);
    e.error = (r.reserved != 0) || (int'(r.width_bins) > grid_w);
    if (!e.empty) begin
      e.error |= (int'(r.window_x) + w > map_w) || (int'(r.window_y) + h > map_h) || (w > 256)
          || (h > 256);
    end else begin
      e.error |= (r.window_x != 0) || (r.window_y != 0) || (w != 0) || (h != 0);
    end
    e.error |= ceil_half(h) * ceil_half(w) > 1024;
    e.window_x = e.empty ? 0 : int'(r.window_x);
    e.window_y = e.empty ? 0 : int'(r.window_y);
    e.window_w = e.empty ? 0 : w;
    e.window_h = e.empty ? 0 : h;
    e.half_width = ceil_half(e.window_w);
    e.plane = ceil_half(e.window_h) * e.half_width;
    e.groups_fit = groups * e.plane <= 1024;
    e.width_bins = int'(r.width_bins);
    return e;
  endfunction

  // a legal record whose window lies in the map
  function automatic kb_roi_desc_t legal_record(int map_w, int map_h, int grid_w, int groups);
    kb_roi_desc_t r;
    int w;
    int h;
    r = '0;
    r.p0_x = $urandom();
    r.p0_y = $urandom();
    r.u_x = $urandom();
    r.u_y = $urandom();
    r.v_x = $urandom();
    r.v_y = $urandom();
    r.width_bins = 8'($urandom_range(0, grid_w));
    if ($urandom_range(0, 9) == 0) return r;
    w = $urandom_range(1, map_w < 64 ? map_w : 64);
    h = $urandom_range(1, map_h < 32 ? map_h : 32);
    r.window_w = DimW'(w);
    r.window_h = DimW'(h);
    r.window_x = DimW'($urandom_range(0, map_w - w));
    r.window_y = DimW'($urandom_range(0, map_h - h));
    return r;
  endfunction

  // one record that fails exactly one rule, picked by rule
  function automatic kb_roi_desc_t failing_record(int rule, int map_w, int map_h, int grid_w,
                                                  int groups);
    kb_roi_desc_t r;
    r = legal_record(map_w, map_h, grid_w, groups);
    unique case (rule)
      0: r.reserved = 8'(1 << $urandom_range(0, 7));
      1: r.width_bins = 8'(grid_w + 1);
      2: begin
        r.window_w = DimW'(map_w - int'(r.window_x) + 1);
        if (r.window_h == 0) r.window_h = 1;
      end
      3: begin
        r.window_h = DimW'(map_h - int'(r.window_y) + 1);
        if (r.window_w == 0) r.window_w = 1;
      end
      4: begin
        r.window_x = 0;
        r.window_w = 257;
        r.window_h = 1;
      end
      5: begin
        r.window_w = 0;
        r.window_h = 0;
        r.window_x = 0;
        r.window_y = 0;
        unique case ($urandom_range(
            0, 2
        ))
          0: r.window_x = 1;
          1: r.window_y = 1;
          default: r.window_w = 3;
        endcase
      end
      default: begin
        // a window that lies in the map but whose plane is 33 x 33 words
        r.window_x = 0;
        r.window_y = 0;
        r.window_w = 65;
        r.window_h = 65;
      end
    endcase
    return r;
  endfunction

  // memory: reads are taken with random backpressure and answered after a random latency,
  // the beats of the two slots interleaved in any order
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || clear) begin
        reads_q.delete();
      end else begin
        if (read_valid && read_ready) begin
          read_t r;
          int offset;
          offset = int'(read_addr) - TableBase;
          check(offset % RoiRecordBytes == 0, "record read not on a record");
          r.slot = int'(read_slot);
          r.index = offset / RoiRecordBytes;
          r.due = cycle + $urandom_range(1, LatencyMax) +
              ((slow_index >= 0 && r.index >= slow_index) ? 300 * (r.index - slow_index + 1) : 0);
          r.beats_left = 2;
          if (r.index > highest_read) highest_read = r.index;
          if ((lowest_read < 0) || (r.index < lowest_read)) lowest_read = r.index;
          reads_q.push_back(r);
        end
      end
    end
  end

  initial begin
    int pick[$];
    forever begin
      @(negedge clk);
      pick.delete();
      read_ready <= ($urandom_range(0, 99) < ready_percent);
      beat_valid <= 1'b0;
      if (rst_n && !clear) begin
        for (int i = 0; i < reads_q.size(); i++) begin
          bit first_of_slot;
          first_of_slot = 1'b1;
          for (int j = 0; j < i; j++) if (reads_q[j].slot == reads_q[i].slot) first_of_slot = 1'b0;
          if (first_of_slot && reads_q[i].due <= cycle) pick.push_back(i);
        end
        if (pick.size() != 0 && $urandom_range(0, 3) != 0) begin
          int i;
          kb_roi_desc_t r;
          i = pick[$urandom_range(0, pick.size()-1)];
          r = table_q.exists(reads_q[i].index) ? table_q[reads_q[i].index] : '0;
          beat_valid <= 1'b1;
          beat_slot  <= reads_q[i].slot[0];
          beat_data  <= (reads_q[i].beats_left == 2) ? r[127:0] : r[255:128];
          reads_q[i].beats_left--;
          if (reads_q[i].beats_left == 0) begin
            reads_q.delete(i);
            reads_done++;
          end
        end
      end
    end
  end

  // walker: pops in order with backpressure and compares with the expected record
  always @(negedge clk) begin
    rec_ready <= popping && ($urandom_range(0, 99) < pop_percent);
  end

  task automatic start_layer(int rois, int map_w, int map_h, int grid_w, int groups);
    @(negedge clk);
    layer = '0;
    layer.op = OpRoi;
    layer.roi = 1'b1;
    layer.in_w = DimW'(map_w);
    layer.in_h = DimW'(map_h);
    layer.out_w = DimW'(grid_w);
    layer.rois_last = RoiIdxW'(rois - 1);
    layer.roi_groups_last = 4'(groups - 1);
    layer.ofs_base = AxiAddrW'(TableBase);
    start = 1'b1;
    start_roi = RoiIdxW'(start_index);
    @(negedge clk);
    start = 1'b0;
    start_roi = '0;
  endtask

  // Runs one layer to its end from ROI start_index: every record, or up to the first failing one.
  task automatic run_layer(string name, int rois, int map_w, int map_h, int grid_w, int groups,
                           int fail_at, int fail_rule, bit leave_open);
    int first_error;
    int errors_before;
    errors_before = errors;
    first_error   = -1;
    table_q.delete();
    for (int r = 0; r < rois; r++) begin
      table_q[r] = (r == fail_at) ? failing_record(fail_rule, map_w, map_h, grid_w, groups) :
          legal_record(map_w, map_h, grid_w, groups);
      if (first_error < 0 && r >= start_index && expected(
              table_q[r], map_w, map_h, grid_w, groups
          ).error) begin
        first_error = r;
      end
    end
    highest_read = -1;
    lowest_read = -1;
    popped = start_index;
    start_layer(rois, map_w, map_h, grid_w, groups);
    popping = 1'b1;
    forever begin
      @(posedge clk);
      if (rec_valid && rec_ready) begin
        expect_t e;
        e = expected(table_q[popped], map_w, map_h, grid_w, groups);
        check(rec.error == e.error, $sformatf(
              "%s: record %0d error %0b, expected %0b", name, popped, rec.error, e.error));
        if (!e.error) begin
          check(
              rec.affine == {table_q[popped].v_y, table_q[popped].v_x, table_q[popped].u_y,
                               table_q[popped].u_x, table_q[popped].p0_y, table_q[popped].p0_x},
              $sformatf("%s: record %0d steps", name, popped));
          check(
              (int'(rec.window_x) == e.window_x) && (int'(rec.window_y) == e.window_y)
                && (int'(rec.window_w) == e.window_w) && (int'(rec.window_h) == e.window_h),
              $sformatf("%s: record %0d window", name, popped));
          check((int'(rec.half_width) == e.half_width) && (int'(rec.plane) == e.plane), $sformatf(
                "%s: record %0d half width %0d plane %0d, expected %0d %0d",
                name,
                popped,
                rec.half_width,
                rec.plane,
                e.half_width,
                e.plane
                ));
          check(
              (rec.empty == e.empty) && (rec.groups_fit == e.groups_fit)
                && (int'(rec.width_bins) == e.width_bins),
              $sformatf("%s: record %0d flags", name, popped));
        end
        popped++;
        if (e.error || popped == rois) break;
      end
    end
    popping = 1'b0;
    // nothing more is offered, and no record past R - 1 or two past a failing one is read
    repeat (leave_open ? 2 : LatencyMax + 20) begin
      @(posedge clk);
      check(!rec_valid, $sformatf("%s: a record offered after the last one", name));
    end
    check(lowest_read == start_index, $sformatf(
          "%s: first record read %0d, the layer starts at %0d", name, lowest_read, start_index));
    check(highest_read < rois, $sformatf("%s: record %0d read, R is %0d", name, highest_read, rois
          ));
    if (first_error >= 0) begin
      check(popped == first_error + 1, $sformatf(
            "%s: %0d records popped, the first failing one is %0d", name, popped, first_error));
      check(highest_read <= first_error + 2, $sformatf(
            "%s: record %0d read after failing record %0d", name, highest_read, first_error));
    end
    if (!leave_open) begin
      while (reads_q.size() != 0) @(posedge clk);
    end
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    run = 1'b1;
    start = 1'b0;
    start_roi = '0;
    start_index = 0;
    layer = '0;
    read_ready = 1'b0;
    beat_valid = 1'b0;
    beat_slot = 1'b0;
    beat_data = '0;
    rec_ready = 1'b0;
    popping = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    reads_done = 0;
    ready_percent = 70;
    pop_percent = 60;
    slow_index = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // legal layers of several shapes, one ROI up to many
    run_layer("roi_fetch_one", 1, 20, 10, 4, 1, -1, 0, 1'b0);
    run_layer("roi_fetch_many", 40, 160, 96, 32, 4, -1, 0, 1'b0);
    pop_percent   = 100;
    ready_percent = 100;
    run_layer("roi_fetch_fast_walker", 25, 4095, 300, 128, 16, -1, 0, 1'b0);
    pop_percent = 10;
    run_layer("roi_fetch_slow_walker", 12, 64, 64, 8, 7, -1, 0, 1'b0);
    pop_percent   = 60;
    ready_percent = 70;

    // each record rule alone, at the first ROI, in the middle and at the last
    // (the width rule needs a map wider than 256 to fail alone)
    for (int rule = 0; rule < 7; rule++) begin
      int map;
      map = (rule == 4) ? 300 : 100;
      run_layer($sformatf("roi_fetch_rule%0d_first", rule), 6, map, 80, 32, 2, 0, rule, 1'b0);
      run_layer($sformatf("roi_fetch_rule%0d_middle", rule), 9, map, 80, 32, 2, 4, rule, 1'b0);
      run_layer($sformatf("roi_fetch_rule%0d_last", rule), 5, map, 80, 32, 2, 4, rule, 1'b0);
    end

    // A failing record leaves a read of the next one out, and the next layer starts at once.
    // The late beats of that read must not reach the new layer.
    ready_percent = 100;
    // record 3 fails and arrives late, and record 4, read before it arrives, later still
    slow_index = 3;
    run_layer("roi_fetch_error_then_start", 10, 50, 50, 16, 1, 3, 1, 1'b1);
    check(reads_q.size() != 0, "no read left out at the start of the next layer");
    slow_index = -1;
    run_layer("roi_fetch_start_after_error", 8, 50, 50, 16, 1, -1, 0, 1'b0);
    ready_percent = 70;

    // clear in the middle of a layer, then a new layer
    table_q.delete();
    for (int r = 0; r < 20; r++) table_q[r] = legal_record(80, 40, 16, 2);
    start_layer(20, 80, 40, 16, 2);
    repeat ($urandom_range(5, 40)) @(posedge clk);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    check(!rec_valid && !read_valid, "records or reads after the clear");
    run_layer("roi_fetch_after_clear", 7, 80, 40, 16, 2, -1, 0, 1'b0);

    // a layer resumed at a later ROI reads from that ROI's record on
    start_index = 17;
    run_layer("roi_fetch_resume_middle", 40, 160, 96, 32, 4, -1, 0, 1'b0);
    start_index = 5;
    run_layer("roi_fetch_resume_last", 6, 64, 64, 8, 3, -1, 0, 1'b0);
    start_index = 3;
    run_layer("roi_fetch_resume_error", 9, 100, 80, 32, 2, 6, 2, 1'b0);
    start_index   = 1000;
    pop_percent   = 100;
    ready_percent = 100;
    run_layer("roi_fetch_resume_high_index", 1024, 100, 80, 32, 2, -1, 0, 1'b0);
    start_index = 0;

    if (errors != 0 && failed == 0) begin
      $display("FAIL roi_fetch_between_layers");
      failed++;
    end
    $display("cmd_roi_fetch: %0d checks, %0d wrong, %0d reads", checks, errors, reads_done);
    $display("cmd_roi_fetch: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
