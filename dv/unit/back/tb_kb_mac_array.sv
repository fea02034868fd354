module tb_kb_mac_array;
  import kb_pkg::*;

  localparam int Passes = 300;

  typedef logic [ArrayCols-1:0][7:0] weight_row_t;

  typedef struct {
    string             group;
    logic [PixelW-1:0] pixel;
    logic              c_buffer;
    logic              first_pass;
    logic              c_done;
    logic [AccW-1:0]   total[ArrayCols];
  } expect_t;

  logic                        clk;
  logic                        rst_n;
  logic                        clear;
  logic                        step_valid;
  kb_act_vec_t                 step;
  logic                        shadow_we;
  logic         [         3:0] shadow_row;
  logic         [WgtWordW-1:0] shadow_data;
  logic                        swap;
  logic                        read_valid;
  kb_acc_read_t                read;
  logic                        csa_valid;
  kb_acc_csa_t                 csa;
  logic                        fire;

  weight_row_t                 shadow_model   [ArrayRows];
  weight_row_t                 active_model   [ArrayRows];
  expect_t                     expected       [        $];
  kb_acc_read_t                reads          [        $];
  int                          swaps_expected;
  int                          swaps_seen;
  int                          fires_seen;
  int                          steps_sent;
  string                       group;
  string                       group_order    [        $];
  int                          group_checks   [string];
  int                          group_errors   [string];
  bit                          recent_valid   [2];
  logic         [  PixelW-1:0] recent_pixel   [2];
  bit                          recent_buffer  [2];

  kb_mac_array u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cmd_all_clear_i      (clear),
    .interp_mac_valid_i   (step_valid),
    .interp_mac_i         (step),
    .seq_mac_shadow_we_i  (shadow_we),
    .seq_mac_shadow_row_i (shadow_row),
    .seq_mac_shadow_data_i(shadow_data),
    .mac_seq_swap_o       (swap),
    .mac_acc_read_valid_o (read_valid),
    .mac_acc_read_o       (read),
    .mac_acc_csa_valid_o  (csa_valid),
    .mac_acc_csa_o        (csa),
    .mac_host_fire_o      (fire)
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

  // column sums from the weight-block layout
  function automatic expect_t expect_of(kb_act_vec_t vec);
    expect_t item;
    int total;
    int act_low;
    int act_high;
    int weight;
    item.group = group;
    item.pixel = vec.tag.pixel;
    item.c_buffer = vec.tag.c_buffer;
    item.first_pass = vec.tag.first_pass;
    item.c_done = vec.tag.c_done;
    for (int c = 0; c < ArrayCols; c++) begin
      total = 0;
      for (int r = 0; r < ArrayRows; r++) begin
        act_low  = int'(signed'(vec.data[8*r+:8]));
        act_high = int'(signed'(vec.data[ActWordW+8*r+:8]));
        weight   = int'(signed'(active_model[r][c]));
        if (vec.int4) begin
          total += act_low * int'(signed'(active_model[r][c][3:0]));
          total += act_high * int'(signed'(active_model[r][c][7:4]));
        end else begin
          total += act_low * weight;
        end
      end
      item.total[c] = AccW'(total);
    end
    return item;
  endfunction

  // outputs: read in stage 1, carry-save pair one cycle later
  task automatic monitor();
    expect_t item;
    kb_acc_read_t read_item;
    logic [ArrayCols-1:0][AccW-1:0] csa_sum;
    bit ok;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (swap) begin
          swaps_seen++;
        end
        if (fire) begin
          fires_seen++;
        end
        // a read taken in a clear cycle gets no carry-save pair
        if (read_valid && !clear) begin
          reads.push_back(read);
        end
        if (csa_valid) begin
          if (expected.size() == 0 || reads.size() == 0) begin
            count("mac.unexpected_output", 1'b0);
          end else begin
            item = expected.pop_front();
            read_item = reads.pop_front();
            ok = (csa.pixel == item.pixel) && (csa.c_buffer == item.c_buffer)
                && (csa.first_pass == item.first_pass) && (csa.c_done == item.c_done)
                && (read_item.pixel == item.pixel) && (read_item.c_buffer == item.c_buffer)
                && (read_item.first_pass == item.first_pass);
            csa_sum = csa.sum;
            for (int c = 0; c < ArrayCols; c++) begin
              ok = ok && ((csa_sum[c] + csa.carry[c]) === item.total[c]);
            end
            count(item.group, ok);
            if (!ok && group_errors[item.group] < 4) begin
              $display("mac: ERROR pixel %0d column 0 got %h expected %h", item.pixel,
                       csa_sum[0] + csa.carry[0], item.total[0]);
            end
          end
        end
        // the steps that entered in the cycle before a clear are dropped with it
        if (clear) begin
          reads.delete();
        end
      end
    end
  endtask

  // The accumulator rules: a reading step keeps off the bank written by the step two
  // cycles ahead, and off a pixel whose write is still in flight.
  function automatic bit may_enter(kb_step_tag_t tag);
    if (tag.first_pass) begin
      return 1'b1;
    end
    if (recent_valid[1] && (recent_buffer[1] == tag.c_buffer)
        && (recent_pixel[1][1] == tag.pixel[1])) begin
      return 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      if (recent_valid[k] && (recent_buffer[k] == tag.c_buffer) && (recent_pixel[k] == tag.pixel)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void note_cycle(bit valid, kb_step_tag_t tag);
    recent_valid[1]  = recent_valid[0];
    recent_pixel[1]  = recent_pixel[0];
    recent_buffer[1] = recent_buffer[0];
    recent_valid[0]  = valid;
    recent_pixel[0]  = tag.pixel;
    recent_buffer[0] = tag.c_buffer;
  endfunction

  task automatic write_shadow(logic [3:0] row, weight_row_t data);
    @(negedge clk);
    step_valid = 1'b0;
    note_cycle(1'b0, '0);
    shadow_we = 1'b1;
    shadow_row = row;
    shadow_data = data;
    shadow_model[row] = data;
    @(negedge clk);
    shadow_we = 1'b0;
    note_cycle(1'b0, '0);
  endtask

  function automatic weight_row_t random_row(int mode);
    weight_row_t row;
    for (int c = 0; c < ArrayCols; c++) begin
      case (mode)
        1: row[c] = 8'h80;
        2: row[c] = 8'h88;
        3: row[c] = 8'h7f;
        default: row[c] = 8'($urandom);
      endcase
    end
    return row;
  endfunction

  function automatic logic [2*ActWordW-1:0] random_data(int mode);
    logic [2*ActWordW-1:0] data;
    for (int i = 0; i < 2 * ChanPerGroup; i++) begin
      case (mode)
        1: data[8*i+:8] = 8'h80;
        2: data[8*i+:8] = 8'h7f;
        default: data[8*i+:8] = 8'($urandom);
      endcase
    end
    return data;
  endfunction

  // One pass of a block over a tile. While it runs, the shadow may take the next block,
  // one row per idle cycle of the step stream.
  task automatic run_pass(int pixels, bit int4, int weight_mode, int data_mode, bit first, bit done,
                          bit buffer, bit preload);
    kb_act_vec_t vec;
    int p;
    if (preload) begin
      for (int r = 0; r < ArrayRows; r++) begin
        write_shadow(4'(r), random_row(weight_mode));
      end
    end
    p = 0;
    while (p < pixels) begin
      @(negedge clk);
      shadow_we = 1'b0;
      vec.tag = '0;
      vec.tag.pixel = PixelW'(p);
      vec.tag.c_buffer = buffer;
      vec.tag.first_pass = first;
      if (!may_enter(vec.tag) || ($urandom_range(5) == 0)) begin
        step_valid = 1'b0;
        note_cycle(1'b0, '0);
        continue;
      end
      vec.tag.pass_start = (p == 0);
      vec.tag.c_done = done && (p == pixels - 1);
      vec.int4 = int4;
      vec.data = random_data(data_mode);
      if (vec.tag.pass_start) begin
        active_model = shadow_model;
        swaps_expected++;
      end else if ($urandom_range(2) == 0) begin
        shadow_we = 1'b1;
        shadow_row = 4'($urandom);
        shadow_data = random_row(0);
        shadow_model[shadow_row] = shadow_data;
      end
      step_valid = 1'b1;
      step = vec;
      note_cycle(1'b1, vec.tag);
      expected.push_back(expect_of(vec));
      steps_sent++;
      p++;
    end
    @(negedge clk);
    step_valid = 1'b0;
    note_cycle(1'b0, '0);
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    swaps_expected = 0;
    swaps_seen = 0;
    fires_seen = 0;
    steps_sent = 0;
    for (int k = 0; k < 2; k++) begin
      recent_valid[k]  = 1'b0;
      recent_pixel[k]  = '0;
      recent_buffer[k] = 1'b0;
    end
    clear = 1'b0;
    step_valid = 1'b0;
    step = '0;
    shadow_we = 1'b0;
    shadow_row = '0;
    shadow_data = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      monitor();
    join_none

    // INT4 weight -8 against activation -128 in both nibbles
    group = "mac.int4_min_times_min";
    run_pass(16, 1'b1, 2, 1, 1'b1, 1'b0, 1'b0, 1'b1);
    group = "mac.int8_min_times_min";
    run_pass(16, 1'b0, 1, 1, 1'b0, 1'b0, 1'b0, 1'b1);
    group = "mac.int8_max_times_min";
    run_pass(9, 1'b0, 3, 1, 1'b0, 1'b1, 1'b0, 1'b1);

    // random passes, INT8 and INT4, odd and one-pixel lengths
    for (int n = 0; n < Passes; n++) begin
      int pixels;
      bit int4;
      pixels = ($urandom_range(5) == 0) ? 1 : int'($urandom_range(TilePixels, 1));
      int4   = $urandom_range(1) != 0;
      group  = int4 ? "mac.int4_random" : "mac.int8_random";
      run_pass(pixels, int4, 0, 0, (n % 4) == 0, (n % 4) == 3, 1'(n / 4), 1'b1);
    end

    // back-to-back passes with the same block, no shadow write between
    group = "mac.block_reuse";
    for (int n = 0; n < 8; n++) begin
      run_pass(int'($urandom_range(20, 1)), 1'b0, 0, 0, 1'b0, 1'b0, 1'b1, 1'b0);
    end
    repeat (4) @(negedge clk);

    // a clear drops the steps in flight
    group = "mac.after_clear";
    @(negedge clk);
    step_valid = 1'b1;
    step.tag.pass_start = 1'b0;
    @(negedge clk);
    step_valid = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    step_valid = 1'b0;
    repeat (3) @(negedge clk);
    run_pass(12, 1'b0, 0, 0, 1'b1, 1'b1, 1'b0, 1'b1);
    repeat (4) @(negedge clk);

    count("mac.swap_pulses", swaps_seen == swaps_expected);
    count("mac.fire_pulses", fires_seen >= steps_sent && fires_seen <= steps_sent + 2);
    count("mac.all_steps_out", expected.size() == 0);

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
    $display("mac: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
