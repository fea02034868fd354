module tb_kb_accum;
  import kb_pkg::*;

  localparam int Jobs = 400;
  localparam int ResetJob = 150;

  typedef logic [ArrayCols-1:0][AccW-1:0] acc_word_t;

  typedef struct packed {
    logic              valid;
    logic [PixelW-1:0] pixel;
    logic              c_buffer;
    logic              first_pass;
    logic              c_done;
  } step_t;

  logic                      clk;
  logic                      rst_n;
  logic                      clear;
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

  acc_word_t                 reference      [2]      [TilePixels];
  int                        tile_pixels    [2];
  string                     tile_group     [2];
  string                     phase;
  string                     group_order    [$];
  int                        group_checks   [string];
  int                        group_errors   [string];
  bit                        drain_pending  [2];
  int                        ready_seen     [2];
  int                        ready_expected [2];
  step_t                     stage_q;
  int                        steps;
  int                        bubbles;
  int                        drain_overlap;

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

  // c_ready pulses, counted per buffer
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && c_ready) begin
        ready_seen[c_ready_buffer]++;
      end
    end
  end

  // One step of the array: its read now, its carry-save pair in the next cycle. The
  // reference takes the pair when it is driven.
  task automatic mac_cycle(step_t step);
    acc_word_t sum;
    acc_word_t carry;
    @(negedge clk);
    read_valid = step.valid;
    read.pixel = step.pixel;
    read.c_buffer = step.c_buffer;
    read.first_pass = step.first_pass;
    csa_valid = stage_q.valid;
    csa = '0;
    if (stage_q.valid) begin
      for (int c = 0; c < ArrayCols; c++) begin
        sum[c]   = $urandom;
        carry[c] = $urandom;
        if (stage_q.first_pass) begin
          reference[stage_q.c_buffer][stage_q.pixel][c] = sum[c] + carry[c];
        end else begin
          reference[stage_q.c_buffer][stage_q.pixel][c] += sum[c] + carry[c];
        end
      end
      csa.pixel = stage_q.pixel;
      csa.c_buffer = stage_q.c_buffer;
      csa.first_pass = stage_q.first_pass;
      csa.c_done = stage_q.c_done;
      csa.sum = sum;
      csa.carry = carry;
    end
    stage_q = step;
    if (step.valid) begin
      steps++;
    end else begin
      bubbles++;
    end
  endtask

  // passes over one tile into one buffer, parity rule and random bubbles applied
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

  function automatic string kind_of(int pixels);
    if (pixels == 1) begin
      return "one_pixel_pass";
    end else if (pixels == TilePixels) begin
      return "full_tile";
    end else if (pixels % 2 == 1) begin
      return "odd_pass";
    end
    return "even_pass";
  endfunction

  task automatic run_job(bit buffer, int pixels, int passes);
    step_t step;
    step_t idle_step;
    idle_step = '0;
    while (drain_pending[buffer]) begin
      mac_cycle(idle_step);
    end
    tile_pixels[buffer] = pixels;
    tile_group[buffer] = {
      "accum.", phase, ".", kind_of(pixels), (passes == 1) ? ".first_pass_only" : ".accumulate"
    };
    for (int pass = 0; pass < passes; pass++) begin
      for (int p = 0; p < pixels; p++) begin
        step = '0;
        step.valid = 1'b1;
        step.pixel = PixelW'(p);
        step.c_buffer = buffer;
        step.first_pass = (pass == 0);
        step.c_done = (pass == passes - 1) && (p == pixels - 1);
        while (($urandom_range(
            4
        ) == 0) || (stage_q.valid && (stage_q.pixel[0] == step.pixel[0]))) begin
          mac_cycle(idle_step);
        end
        if (drain_pending[!buffer]) begin
          drain_overlap++;
        end
        mac_cycle(step);
      end
    end
    ready_expected[buffer]++;
    drain_pending[buffer] = 1'b1;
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

  // The post-processor drains a ready buffer in a random order, reading one pixel a cycle
  // with bubbles, and checks each word in the cycle after its read.
  task automatic drain(bit buffer);
    int order [$];
    int index;
    int pixel;
    for (int p = 0; p < tile_pixels[buffer]; p++) begin
      order.push_back(p);
    end
    order.shuffle();
    index = 0;
    while (index < order.size()) begin
      @(negedge clk);
      if ($urandom_range(3) == 0) begin
        vpu_valid = 1'b0;
      end else begin
        pixel = order[index];
        vpu_valid = 1'b1;
        vpu_buffer = buffer;
        vpu_pixel = PixelW'(pixel);
        index++;
        @(negedge clk);
        vpu_valid = 1'b0;
        count(tile_group[buffer], vpu_data === reference[buffer][pixel]);
        if (vpu_data !== reference[buffer][pixel]) begin
          if (group_errors[tile_group[buffer]] < 4) begin
            $display("accum: ERROR buffer %0d pixel %0d read %h expected %h", buffer, pixel,
                     vpu_data, reference[buffer][pixel]);
          end
        end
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

  task automatic job_loop(int first, int last);
    bit buffer;
    buffer = 1'b0;
    for (int job = first; job < last; job++) begin
      run_job(buffer, random_pixels(), int'($urandom_range(3, 1)));
      if ($urandom_range(2) != 0) begin
        buffer = !buffer;
      end
    end
    for (int n = 0; n < 2; n++) begin
      mac_cycle('0);
    end
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    read_valid = 1'b0;
    csa_valid = 1'b0;
    vpu_valid = 1'b0;
    stage_q = '0;
    drain_pending[0] = 1'b0;
    drain_pending[1] = 1'b0;
    repeat (3) @(negedge clk);
    for (int b = 0; b < 2; b++) begin
      ready_seen[b] = 0;
      ready_expected[b] = 0;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    phase = "before_reset";
    steps = 0;
    bubbles = 0;
    drain_overlap = 0;
    stage_q = '0;
    clear = 1'b0;
    read_valid = 1'b0;
    read = '0;
    csa_valid = 1'b0;
    csa = '0;
    vpu_valid = 1'b0;
    vpu_buffer = 1'b0;
    vpu_pixel = '0;
    for (int b = 0; b < 2; b++) begin
      drain_pending[b] = 1'b0;
      ready_seen[b] = 0;
      ready_expected[b] = 0;
      tile_pixels[b] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // jobs, then a reset in mid-traffic, then jobs again from the first cycle
    fork
      drain_loop();
    join_none
    fork
      begin
        job_loop(0, ResetJob);
      end
      begin
        repeat (15000) @(negedge clk);
      end
    join_any
    disable fork;
    reset_block();
    phase = "after_reset";
    fork
      drain_loop();
    join_none
    job_loop(ResetJob, Jobs);
    while (drain_pending[0] || drain_pending[1]) begin
      @(negedge clk);
    end
    disable fork;

    for (int b = 0; b < 2; b++) begin
      count($sformatf("accum.c_ready_buffer%0d", b), ready_seen[b] == ready_expected[b]);
      if (ready_seen[b] != ready_expected[b]) begin
        $display("accum: ERROR buffer %0d ready %0d times, expected %0d", b, ready_seen[b],
                 ready_expected[b]);
      end
    end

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
    $display("accum: %0d steps, %0d idle cycles, %0d steps beside a drain", steps, bubbles,
             drain_overlap);
    $display("accum: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
