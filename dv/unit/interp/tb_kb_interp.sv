module tb_kb_interp;
  import kb_pkg::*;

  import "DPI-C" function int kb_interp_model_int(
    int c00,
    int c01,
    int c10,
    int c11,
    int valid,
    int fx,
    int fy,
    int mask,
    int mask_en
  );

  import "DPI-C" function real kb_interp_model_real(
    int c00,
    int c01,
    int c10,
    int c11,
    int valid,
    int fx,
    int fy,
    int mask,
    int mask_en
  );

  localparam int RandomSamples = 40000;
  localparam int DirectedRepeats = 64;
  localparam int Latency = 2;

  typedef struct {
    string                 group;
    longint                cycle;
    logic [2*ActWordW-1:0] data;
    kb_step_tag_t          tag;
    logic                  int4;
    bit                    blend;
    real                   ideal[ChanPerGroup];
  } expect_t;

  logic         clk;
  logic         rst_n;
  logic         clear;
  logic         in_valid;
  kb_blend_in_t in_sample;
  logic         out_valid;
  kb_act_vec_t  out_vec;

  expect_t      expected       [$];
  longint       cycle;
  string        group;
  string        group_order    [$];
  int           group_samples  [string];
  int           group_errors   [string];
  int           compared;
  longint       blend_channels;
  longint       within_one;
  longint       within_two;
  longint       beyond_two;
  real          worst_error;

  kb_interp u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cmd_all_clear_i      (clear),
    .gather_interp_valid_i(in_valid),
    .gather_interp_i      (in_sample),
    .interp_mac_valid_o   (out_valid),
    .interp_mac_o         (out_vec)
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

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      check_output();
      cycle++;
    end
  end

  // stimulus helpers
  function automatic logic [7:0] random_byte(int extreme);
    case (extreme)
      1: return 8'h7f;
      2: return 8'h80;
      3: return ($urandom_range(1) != 0) ? 8'h7f : 8'h80;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic kb_blend_in_t random_sample();
    kb_blend_in_t sample;
    int extreme;
    sample = '0;
    sample.tag = kb_step_tag_t'($urandom);
    extreme = ($urandom_range(9) == 0) ? int'($urandom_range(3, 1)) : 0;
    for (int i = 0; i < 4; i++) begin
      for (int ch = 0; ch < ChanPerGroup; ch++) begin
        sample.corner[i][8*ch+:8] = random_byte(extreme);
      end
    end
    if ($urandom_range(7) == 0) begin
      sample.frac_x = '0;
      sample.frac_y = '0;
    end else begin
      sample.frac_x = FracW'($urandom);
      sample.frac_y = FracW'($urandom);
    end
    sample.integer_pos = (sample.frac_x == '0) && (sample.frac_y == '0);
    sample.corner_valid = ($urandom_range(9) < 7) ? 4'hf : 4'($urandom);
    sample.mask_en = 1'($urandom_range(1));
    case ($urandom_range(
        9
    ))
      0: sample.mask = 8'd0;
      1: sample.mask = 8'd255;
      default: sample.mask = 8'($urandom);
    endcase
    sample.int4 = ($urandom_range(9) < 3);
    sample.pad = ($urandom_range(19) == 0);
    sample.pad_value = 8'($urandom);
    return sample;
  endfunction

  // expected output from the rules
  function automatic expect_t expect_of(kb_blend_in_t sample);
    expect_t item;
    logic [7:0] corner_byte[4];
    bit bypass;
    logic [7:0] value;
    item.group = group;
    item.cycle = cycle;
    item.tag = sample.tag;
    item.int4 = sample.int4;
    item.data = '0;
    bypass = sample.integer_pos && !sample.mask_en;
    item.blend = !sample.pad && !bypass;
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      item.ideal[ch] = 0.0;
      for (int i = 0; i < 4; i++) begin
        corner_byte[i] = sample.corner[i][8*ch+:8];
      end
      if (sample.pad) begin
        item.data[8*ch+:8] = sample.pad_value;
        if (sample.int4) begin
          item.data[ActWordW+8*ch+:8] = sample.pad_value;
        end
      end else if (bypass) begin
        if (sample.corner_valid[0]) begin
          item.data[8*ch+:8] = corner_byte[0];
        end
        if (sample.int4 && sample.corner_valid[1]) begin
          item.data[ActWordW+8*ch+:8] = corner_byte[1];
        end
      end else begin
        value = 8'(kb_interp_model_int(
            int'(signed'(corner_byte[0])),
            int'(signed'(corner_byte[1])),
            int'(signed'(corner_byte[2])),
            int'(signed'(corner_byte[3])),
            int'(sample.corner_valid),
            int'(sample.frac_x),
            int'(sample.frac_y),
            int'(sample.mask),
            int'(sample.mask_en)
        ));
        item.data[8*ch+:8] = value;
        item.ideal[ch] = kb_interp_model_real(
            int'(signed'(corner_byte[0])),
            int'(signed'(corner_byte[1])),
            int'(signed'(corner_byte[2])),
            int'(signed'(corner_byte[3])),
            int'(sample.corner_valid),
            int'(sample.frac_x),
            int'(sample.frac_y),
            int'(sample.mask),
            int'(sample.mask_en)
        );
      end
    end
    return item;
  endfunction

  task automatic drive(kb_blend_in_t sample);
    @(negedge clk);
    in_valid  = 1'b1;
    in_sample = sample;
    expected.push_back(expect_of(sample));
    @(negedge clk);
    in_valid  = 1'b0;
    in_sample = random_sample();
  endtask

  task automatic drive_stream(kb_blend_in_t sample, bit bubble);
    @(negedge clk);
    in_valid  = 1'b1;
    in_sample = sample;
    expected.push_back(expect_of(sample));
    if (bubble) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  task automatic idle(int cycles);
    @(negedge clk);
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // output check
  task automatic check_output();
    expect_t item;
    real error;
    bit ok;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $display("interp: ERROR output with nothing expected at cycle %0d", cycle);
        group_errors[group]++;
      end else begin
        item = expected.pop_front();
        ok = (out_vec.data === item.data) && (out_vec.tag === item.tag)
            && (out_vec.int4 === item.int4);
        group_samples[item.group]++;
        if (!ok) begin
          group_errors[item.group]++;
          if (group_errors[item.group] < 4) begin
            $display("interp: ERROR sample from cycle %0d: got %h expected %h", item.cycle,
                     out_vec.data, item.data);
          end
        end
        compared++;
        if (item.blend) begin
          for (int ch = 0; ch < ChanPerGroup; ch++) begin
            error = real'(signed'(out_vec.data[8*ch+:8])) - item.ideal[ch];
            if (error < 0.0) begin
              error = -error;
            end
            if (error > worst_error) begin
              worst_error = error;
            end
            blend_channels++;
            if (error <= 1.0) begin
              within_one++;
            end
            if (error <= 2.0) begin
              within_two++;
            end else begin
              beyond_two++;
            end
          end
        end
      end
    end
  endtask

  // Samples still in the two stages are dropped by a clear. The check runs at the edge
  // that takes the clear.
  task automatic pulse_clear();
    longint clear_cycle;
    @(negedge clk);
    clear = 1'b1;
    in_valid = 1'b1;
    in_sample = random_sample();
    clear_cycle = cycle;
    @(negedge clk);
    clear = 1'b0;
    in_valid = 1'b0;
    while (expected.size() > 0 && expected[$].cycle >= clear_cycle - longint'(Latency) + 1) begin
      void'(expected.pop_back());
    end
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void start_group(string name);
    group = name;
    group_order.push_back(name);
    group_samples[name] = 0;
    group_errors[name]  = 0;
  endfunction

  task automatic directed(logic [3:0] valid, int fx_lo, int fx_hi, int fy_lo, int fy_hi,
                          int mask_mode, int extreme);
    kb_blend_in_t sample;
    for (int n = 0; n < DirectedRepeats; n++) begin
      sample = random_sample();
      sample.pad = 1'b0;
      sample.corner_valid = valid;
      sample.frac_x = FracW'($urandom_range(fx_hi, fx_lo));
      sample.frac_y = FracW'($urandom_range(fy_hi, fy_lo));
      sample.integer_pos = (sample.frac_x == '0) && (sample.frac_y == '0);
      case (mask_mode)
        0: sample.mask_en = 1'b0;
        1: begin
          sample.mask_en = 1'b1;
          sample.mask = 8'd0;
        end
        2: begin
          sample.mask_en = 1'b1;
          sample.mask = 8'd255;
        end
        default: ;
      endcase
      if (extreme != 0) begin
        for (int i = 0; i < 4; i++) begin
          for (int ch = 0; ch < ChanPerGroup; ch++) begin
            sample.corner[i][8*ch+:8] = random_byte(extreme);
          end
        end
      end
      drive_stream(sample, ($urandom_range(3) == 0));
    end
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    kb_blend_in_t sample;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    compared = 0;
    blend_channels = 0;
    within_one = 0;
    within_two = 0;
    beyond_two = 0;
    worst_error = 0.0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_sample = random_sample();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    start_group("interp.first_after_reset");
    drive(random_sample());

    // corners 01 and 11 outside at x = W-1 with a zero fraction
    start_group("interp.zero_fraction_right_edge");
    directed(4'b0101, 0, 0, 0, 63, 3, 0);
    directed(4'b0101, 0, 0, 0, 63, 0, 3);
    // corners 00 and 10 outside for -1 < x < 0
    start_group("interp.negative_x");
    directed(4'b1010, 1, 63, 0, 63, 3, 0);
    directed(4'b1010, 1, 63, 0, 63, 3, 3);
    start_group("interp.all_corners_outside");
    directed(4'b0000, 0, 63, 0, 63, 3, 0);
    start_group("interp.mask_zero");
    directed(4'b1111, 0, 63, 0, 63, 1, 0);
    start_group("interp.mask_255");
    directed(4'b1111, 0, 63, 0, 63, 2, 0);
    directed(4'b1111, 0, 63, 0, 63, 2, 1);
    start_group("interp.corner_max");
    directed(4'b1111, 0, 63, 0, 63, 0, 1);
    start_group("interp.corner_min");
    directed(4'b1111, 0, 63, 0, 63, 0, 2);
    start_group("interp.corner_extremes");
    directed(4'b1111, 0, 63, 0, 63, 3, 3);
    start_group("interp.pass_through");
    directed(4'b1111, 0, 0, 0, 0, 0, 0);
    directed(4'b0001, 0, 0, 0, 0, 0, 3);
    start_group("interp.pass_through_outside");
    directed(4'b1110, 0, 0, 0, 0, 0, 0);

    start_group("interp.pad");
    for (int n = 0; n < DirectedRepeats; n++) begin
      sample = random_sample();
      sample.pad = 1'b1;
      drive_stream(sample, 1'b0);
    end
    idle(4);

    // random stream with bubbles, a clear and a reset in mid-traffic
    start_group("interp.random");
    for (int n = 0; n < RandomSamples; n++) begin
      drive_stream(random_sample(), ($urandom_range(4) == 0));
      if (n == RandomSamples / 3) begin
        pulse_clear();
      end
      if (n == 2 * RandomSamples / 3) begin
        pulse_reset();
        start_group("interp.first_after_mid_reset");
        drive(random_sample());
        start_group("interp.random_after_reset");
      end
    end
    idle(8);

    passed = 0;
    failed = 0;
    foreach (group_order[i]) begin
      if (group_errors[group_order[i]] == 0 && group_samples[group_order[i]] > 0) begin
        $display("PASS %s (%0d samples)", group_order[i], group_samples[group_order[i]]);
        passed++;
      end else begin
        $display("FAIL %s (%0d of %0d samples wrong)", group_order[i],
                 group_errors[group_order[i]], group_samples[group_order[i]]);
        failed++;
      end
    end

    if (expected.size() == 0) begin
      $display("PASS interp.all_samples_out");
      passed++;
    end else begin
      $display("FAIL interp.all_samples_out (%0d missing)", expected.size());
      failed++;
    end

    // accuracy against the double-precision model
    $display(
        "interp: %0d blended channels, %0.3f%% within 1 LSB, %0.3f%% within 2 LSB, %0d beyond, worst %0.3f",
        blend_channels, 100.0 * real'(within_one) / real'(blend_channels),
        100.0 * real'(within_two) / real'(blend_channels), beyond_two, worst_error);
    if (real'(within_one) >= 0.99 * real'(blend_channels)) begin
      $display("PASS interp.accuracy_1lsb");
      passed++;
    end else begin
      $display("FAIL interp.accuracy_1lsb");
      failed++;
    end
    if (beyond_two == 0) begin
      $display("PASS interp.accuracy_2lsb");
      passed++;
    end else begin
      $display("FAIL interp.accuracy_2lsb");
      failed++;
    end

    $display("interp: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
