module tb_kb_accum;
  import kb_pkg::*;

  // the gather read stage and the two interpolator stages lie between the pop and the array
  localparam int PopToArray = 3;
  localparam int ReadToWrite = 2;
  localparam int PipeDepth = PopToArray + ReadToWrite;
  localparam int RandomJobs = 400;
  localparam int ResetJob = 150;
  localparam int MapLowJobs = 60;
  localparam int AttentionJobs = 60;
  localparam int PointsMax = 16;

  typedef logic [ArrayCols-1:0][AccW-1:0] acc_word_t;

  typedef struct {
    bit                valid;
    int                job;
    logic [PixelW-1:0] pixel;
    bit                c_buffer;
    bit                first_pass;
    bit                c_done;
    bit                stage_low;
    bit                acc_map_low;
    bit                attn;
    bit                point_last;
    int                points;
  } step_t;

  typedef struct {
    string group;
    int    pixels;
    bit    attn;
    bit    map_low;
    int    stall_one_in;
    int    hazard_stalls;
  } job_t;

  logic                      clk;
  logic                      rst_n;
  logic                      clear;
  logic                      head_valid;
  logic                      head_go;
  kb_step_tag_t              head_tag;
  logic                      hazard_clear;
  logic                      issue;
  logic                      read_valid;
  kb_acc_read_t              read;
  logic                      csa_valid;
  kb_acc_csa_t               csa;
  logic                      vpu_valid;
  logic                      vpu_buffer;
  logic         [PixelW-1:0] vpu_pixel;
  acc_word_t                 vpu_data;
  logic                      c_ready;
  logic                      c_ready_buffer;

  acc_word_t                 reference      [        2] [TilePixels];
  int                        tile_pixels    [        2];
  int                        tile_job       [        2];
  bit                        drain_pending  [        2];
  int                        ready_seen     [        2];
  int                        ready_expected [        2];
  step_t                     queue          [        $];
  step_t                     pipe           [PipeDepth];
  job_t                      jobs           [        $];
  string                     group_order    [        $];
  int                        group_checks   [string];
  int                        group_errors   [string];
  int                        stall_one_in;
  int                        steps;
  int                        drain_overlap;

  assign issue = head_valid && head_go && hazard_clear;

  kb_acc_hazard u_hazard (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_all_clear_i(clear),
      .head_tag_i     (head_tag),
      .head_clear_o   (hazard_clear),
      .head_issue_i   (issue)
  );

  kb_accum u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .cmd_all_clear_i         (clear),
      .mac_acc_read_valid_i    (read_valid),
      .mac_acc_read_i          (read),
      .mac_acc_csa_valid_i     (csa_valid),
      .mac_acc_csa_i           (csa),
      .vpu_acc_rd_valid_i      (vpu_valid),
      .vpu_acc_rd_buffer_i     (vpu_buffer),
      .vpu_acc_rd_pixel_i      (vpu_pixel),
      .acc_vpu_rd_data_o       (vpu_data),
      .acc_cmd_c_ready_o       (c_ready),
      .acc_cmd_c_ready_buffer_o(c_ready_buffer)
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

  function automatic void count(string name, bit ok);
    if (!group_checks.exists(name)) begin
      group_order.push_back(name);
      group_checks[name] = 0;
      group_errors[name] = 0;
    end
    group_checks[name]++;
    if (!ok) begin
      group_errors[name]++;
    end
  endfunction

  // c_ready pulses, counted per buffer
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && c_ready) begin
        ready_seen[c_ready_buffer]++;
      end
    end
  end

  // One cycle of the stream: the queue head is offered to the hazard rule, the step at the
  // array input reads, and the step two cycles further writes a random carry-save pair
  // that the reference adds.
  task automatic stream_cycle();
    step_t     popped;
    acc_word_t sum;
    acc_word_t carry;
    step_t     writer;
    @(negedge clk);
    head_valid = queue.size() > 0;
    head_tag   = '0;
    if (head_valid) begin
      head_tag.pixel            = queue[0].pixel;
      head_tag.c_buffer         = queue[0].c_buffer;
      head_tag.first_pass       = queue[0].first_pass;
      head_tag.c_done           = queue[0].c_done;
      head_tag.stage_low        = queue[0].stage_low;
      head_tag.acc_map_low      = queue[0].acc_map_low;
      head_tag.attn             = queue[0].attn;
      head_tag.point_last       = queue[0].point_last;
      head_tag.query_last_point = QueryPointW'(queue[0].points - 1);
    end
    head_go = 1'b1;
    if (head_valid && (jobs[queue[0].job].stall_one_in != 0)) begin
      head_go = $urandom_range(jobs[queue[0].job].stall_one_in - 1) != 0;
    end

    read_valid = pipe[PopToArray-1].valid;
    read = '0;
    read.pixel = pipe[PopToArray-1].pixel;
    read.c_buffer = pipe[PopToArray-1].c_buffer;
    read.first_pass = pipe[PopToArray-1].first_pass;
    read.acc_map_low = pipe[PopToArray-1].acc_map_low;

    writer = pipe[PipeDepth-1];
    csa_valid = writer.valid;
    csa = '0;
    if (writer.valid) begin
      for (int c = 0; c < ArrayCols; c++) begin
        sum[c]   = $urandom;
        carry[c] = $urandom;
        if (writer.first_pass) begin
          reference[writer.c_buffer][writer.pixel][c] = sum[c] + carry[c];
        end else begin
          reference[writer.c_buffer][writer.pixel][c] += sum[c] + carry[c];
        end
      end
      csa.pixel = writer.pixel;
      csa.c_buffer = writer.c_buffer;
      csa.first_pass = writer.first_pass;
      csa.acc_map_low = writer.acc_map_low;
      csa.c_done = writer.c_done;
      csa.sum = sum;
      csa.carry = carry;
    end
    if (vpu_valid && read_valid) begin
      drain_overlap++;
    end

    @(posedge clk);
    if (head_valid && head_go && !hazard_clear) begin
      jobs[queue[0].job].hazard_stalls++;
    end
    popped = '{default: 0};
    if (issue) begin
      popped = queue.pop_front();
      popped.valid = !popped.stage_low && !(popped.attn && !popped.point_last);
      steps++;
    end
    for (int s = PipeDepth - 1; s > 0; s--) begin
      pipe[s] = pipe[s-1];
    end
    pipe[0] = popped;
  endtask

  task automatic stream_loop();
    forever begin
      stream_cycle();
    end
  endtask

  // One tile: passes over its pixels into one buffer, queued once the post-processor has
  // drained that buffer. Deformable INT4 pixels take a staging step before each step.
  task automatic run_job(string group, bit buffer, int pixels, int passes, bit map_low);
    job_t  job;
    step_t step;
    while (drain_pending[buffer]) begin
      @(negedge clk);
    end
    job.group = group;
    job.pixels = pixels;
    job.attn = 1'b0;
    job.map_low = map_low;
    job.stall_one_in = stall_one_in;
    job.hazard_stalls = 0;
    jobs.push_back(job);
    tile_pixels[buffer] = pixels;
    tile_job[buffer] = jobs.size() - 1;
    for (int pass = 0; pass < passes; pass++) begin
      for (int p = 0; p < pixels; p++) begin
        step = '{default: 0};
        step.job = jobs.size() - 1;
        step.pixel = PixelW'(p);
        step.c_buffer = buffer;
        step.acc_map_low = map_low;
        if (map_low) begin
          step.stage_low = 1'b1;
          queue.push_back(step);
          step.stage_low = 1'b0;
        end
        step.first_pass = (pass == 0);
        step.c_done = (pass == passes - 1) && (p == pixels - 1);
        queue.push_back(step);
      end
    end
    ready_expected[buffer]++;
    drain_pending[buffer] = 1'b1;
  endtask

  // An attention tile: each query pops its points, and only the last reaches the array, as a
  // first write. With two or more points the steps take the low-bit bank map.
  task automatic run_attention_job(string group, bit buffer, int queries, int points);
    job_t  job;
    step_t step;
    while (drain_pending[buffer]) begin
      @(negedge clk);
    end
    job.group = group;
    job.pixels = queries;
    job.attn = 1'b1;
    job.map_low = points >= 2;
    job.stall_one_in = stall_one_in;
    job.hazard_stalls = 0;
    jobs.push_back(job);
    tile_pixels[buffer] = queries;
    tile_job[buffer] = jobs.size() - 1;
    for (int q = 0; q < queries; q++) begin
      for (int k = 0; k < points; k++) begin
        step = '{default: 0};
        step.job = jobs.size() - 1;
        step.pixel = PixelW'(q);
        step.c_buffer = buffer;
        step.acc_map_low = job.map_low;
        step.first_pass = 1'b1;
        step.attn = 1'b1;
        step.point_last = (k == points - 1);
        step.points = points;
        step.c_done = step.point_last && (q == queries - 1);
        queue.push_back(step);
      end
    end
    ready_expected[buffer]++;
    drain_pending[buffer] = 1'b1;
  endtask

  task automatic attention_jobs();
    int points;
    bit buffer;
    buffer = 1'b0;
    for (int job = 0; job < AttentionJobs; job++) begin
      stall_one_in = ($urandom_range(2) == 0) ? int'($urandom_range(6, 2)) : 0;
      case (job % 4)
        0: points = 1;
        1: points = 2;
        2: points = PointsMax;
        default: points = int'($urandom_range(PointsMax, 1));
      endcase
      run_attention_job($sformatf("accum.attention.points%0d", (points > 2) ? 3 : points), buffer,
                        random_pixels(), points);
      buffer = !buffer;
    end
  endtask

  // The post-processor drains a ready buffer in a random order, one pixel a cycle with
  // bubbles, and checks each word in the cycle after its read.
  task automatic drain(bit buffer);
    int    order [$];
    int    pixel;
    string group;
    group = jobs[tile_job[buffer]].group;
    for (int p = 0; p < tile_pixels[buffer]; p++) begin
      order.push_back(p);
    end
    order.shuffle();
    foreach (order[i]) begin
      @(negedge clk);
      while ($urandom_range(
          3
      ) == 0) begin
        vpu_valid = 1'b0;
        @(negedge clk);
      end
      pixel = order[i];
      vpu_valid = 1'b1;
      vpu_buffer = buffer;
      vpu_pixel = PixelW'(pixel);
      @(negedge clk);
      vpu_valid = 1'b0;
      count(group, vpu_data === reference[buffer][pixel]);
      if ((vpu_data !== reference[buffer][pixel]) && (group_errors[group] < 4)) begin
        $display("accum: ERROR %s buffer %0d pixel %0d read %h expected %h", group, buffer, pixel,
                 vpu_data[0], reference[buffer][pixel][0]);
      end
    end
    drain_pending[buffer] = 1'b0;
  endtask

  task automatic drain_loop();
    forever begin
      @(negedge clk);
      for (int b = 0; b < 2; b++) begin
        if (drain_pending[b] && (ready_seen[b] == ready_expected[b])) begin
          drain(1'(b));
        end
      end
    end
  endtask

  task automatic wait_idle();
    while ((queue.size() != 0) || drain_pending[0] || drain_pending[1]) begin
      @(negedge clk);
    end
  endtask

  function automatic int random_pixels();
    case ($urandom_range(
        5
    ))
      0: return 1;
      1: return TilePixels;
      2: return 2 * int'($urandom_range(TilePixels / 2 - 1, 1)) + 1;
      default: return int'($urandom_range(TilePixels, 1));
    endcase
  endfunction

  function automatic string kind_of(int pixels);
    if (pixels == 1) begin
      return "one_pixel_pass";
    end else if (pixels == TilePixels) begin
      return "full_tile";
    end else if (pixels % 4 == 0) begin
      return "pass_of_4n";
    end else if (pixels % 2 == 1) begin
      return "odd_pass";
    end
    return "even_pass";
  endfunction

  // the listed pass lengths, dense, three passes each, buffers alternating
  task automatic directed_jobs(bit map_low);
    int    lengths[7] = '{1, 2, 3, 4, 5, 16, 63};
    string prefix;
    prefix = map_low ? "accum.map_low" : "accum.directed";
    stall_one_in = 0;
    foreach (lengths[i]) begin
      run_job($sformatf("%s.pass%0d", prefix, lengths[i]), 1'(i), lengths[i], 3, map_low);
    end
    wait_idle();
  endtask

  task automatic random_jobs(int first, int last, bit map_low);
    bit    buffer;
    int    pixels;
    int    passes;
    string prefix;
    string group;
    prefix = map_low ? "accum.map_low" : "accum.random";
    buffer = 1'b0;
    for (int job = first; job < last; job++) begin
      stall_one_in = ($urandom_range(2) == 0) ? 0 : int'($urandom_range(6, 2));
      pixels = random_pixels();
      passes = int'($urandom_range(4, 1));
      group = {prefix, ".", kind_of(pixels)};
      if (passes == 1) begin
        group = {group, ".first_pass_only"};
      end
      run_job(group, buffer, pixels, passes, map_low);
      if ($urandom_range(2) != 0) begin
        buffer = !buffer;
      end
    end
  endtask

  // called at a falling edge, so no rising edge sees the stream's last inputs
  task automatic reset_block();
    rst_n = 1'b0;
    head_valid = 1'b0;
    read_valid = 1'b0;
    csa_valid = 1'b0;
    vpu_valid = 1'b0;
    queue.delete();
    for (int s = 0; s < PipeDepth; s++) begin
      pipe[s] = '{default: 0};
    end
    for (int b = 0; b < 2; b++) begin
      drain_pending[b] = 1'b0;
      ready_seen[b] = 0;
      ready_expected[b] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Dense streams must not wait for the accumulator where the bank map lets them run:
  // passes of a multiple of four pixels, and even passes of deformable INT4 steps. Attention
  // steps never wait.
  task automatic check_throughput();
    foreach (jobs[j]) begin
      if (jobs[j].attn) begin
        count("accum.attention.no_wait", jobs[j].hazard_stalls == 0);
        if (jobs[j].hazard_stalls != 0) begin
          $display("accum: ERROR %s of %0d queries waited %0d cycles for the accumulator",
                   jobs[j].group, jobs[j].pixels, jobs[j].hazard_stalls);
        end
      end else if ((jobs[j].stall_one_in == 0) && (jobs[j].map_low ? (jobs[j].pixels % 2 == 0) : (jobs[j].pixels % 4 == 0))) begin
        count(jobs[j].map_low ? "accum.map_low.no_wait" : "accum.no_wait",
              jobs[j].hazard_stalls == 0);
        if (jobs[j].hazard_stalls != 0) begin
          $display("accum: ERROR %s of %0d pixels waited %0d cycles for the accumulator",
                   jobs[j].group, jobs[j].pixels, jobs[j].hazard_stalls);
        end
      end
    end
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    int map_low;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("map_low=%d", map_low)) begin
      map_low = 0;
    end
    void'($urandom(seed));
    steps = 0;
    drain_overlap = 0;
    stall_one_in = 0;
    clear = 1'b0;
    head_valid = 1'b0;
    head_go = 1'b0;
    head_tag = '0;
    read_valid = 1'b0;
    read = '0;
    csa_valid = 1'b0;
    csa = '0;
    vpu_valid = 1'b0;
    vpu_buffer = 1'b0;
    vpu_pixel = '0;
    for (int s = 0; s < PipeDepth; s++) begin
      pipe[s] = '{default: 0};
    end
    for (int b = 0; b < 2; b++) begin
      drain_pending[b] = 1'b0;
      ready_seen[b] = 0;
      ready_expected[b] = 0;
      tile_pixels[b] = 0;
      tile_job[b] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fork
      stream_loop();
      drain_loop();
    join_none

    if (map_low != 0) begin
      // deformable INT4 stream, one accumulating step every other cycle
      directed_jobs(1'b1);
      random_jobs(0, MapLowJobs, 1'b1);
      wait_idle();
    end else begin
      // listed lengths, then random jobs, a reset in mid-traffic and random jobs again
      directed_jobs(1'b0);
      fork
        random_jobs(0, ResetJob, 1'b0);
        repeat (15000) @(negedge clk);
      join_any
      disable fork;
      reset_block();
      fork
        stream_loop();
        drain_loop();
      join_none
      random_jobs(ResetJob, RandomJobs, 1'b0);
      wait_idle();

      // attention tiles, then standard jobs on the buffers they wrote
      attention_jobs();
      random_jobs(0, 20, 1'b0);
      wait_idle();

      count("accum.drain_beside_steps", drain_overlap > 0);
    end
    repeat (8) @(negedge clk);
    disable fork;

    for (int b = 0; b < 2; b++) begin
      count($sformatf("accum.c_ready_buffer%0d", b), ready_seen[b] == ready_expected[b]);
      if (ready_seen[b] != ready_expected[b]) begin
        $display("accum: ERROR buffer %0d ready %0d times, expected %0d", b, ready_seen[b],
                 ready_expected[b]);
      end
    end
    check_throughput();

    passed = 0;
    failed = 0;
    foreach (group_order[i]) begin
      if (group_errors[group_order[i]] == 0) begin
        $display("PASS %s (%0d checks)", group_order[i], group_checks[group_order[i]]);
        passed++;
      end else begin
        $display("FAIL %s (%0d of %0d checks wrong)", group_order[i], group_errors[group_order[i]],
                 group_checks[group_order[i]]);
        failed++;
      end
    end
    $display("accum: %0d steps, %0d post-processor reads beside array steps", steps, drain_overlap);
    $display("accum: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
