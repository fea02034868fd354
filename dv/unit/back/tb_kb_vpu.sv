module tb_kb_vpu;
  import kb_pkg::*;

  localparam int Posts = 80;
  localparam int ClearPost = 60;

  typedef logic [ArrayCols-1:0][AccW-1:0] acc_word_t;

  typedef struct {
    logic [31:0] bias;
    logic [15:0] mult;
    logic [5:0]  shift;
  } param_t;

  typedef struct {
    string               group;
    logic [ActWordW-1:0] data;
    logic                last;
  } expect_t;

  logic                        clk;
  logic                        rst_n;
  logic                        clear;
  logic                        post_valid;
  kb_post_t                    post;
  logic                        post_ready;
  logic                        wr_valid;
  kb_dma_wr_t                  wr;
  logic                        rd_valid;
  logic                        rd_buffer;
  logic           [PixelW-1:0] rd_pixel;
  acc_word_t                   rd_data;
  logic                        store_valid;
  kb_store_word_t              store;
  logic                        store_ready;
  logic                        c_free;
  logic                        c_free_buffer;
  logic                        p_free;
  logic                        p_free_buffer;
  logic                        o_ready;
  logic                        ofs_wr_valid;
  kb_ofs_wr_t                  ofs_wr;

  acc_word_t                   acc_model     [2]      [TilePixels];
  param_t                      param_model   [2]      [ ArrayCols];
  expect_t                     expected      [$];
  bit                          c_busy        [2];
  bit                          p_busy        [2];
  int                          c_free_count  [2];
  int                          p_free_count  [2];
  int                          posts_issued  [2];
  int                          param_posts   [2];
  int                          acc_mode;
  int                          words_seen;
  int                          stall_cycles;
  int                          ready_percent;
  bit                          discard;
  string                       group_order   [$];
  int                          group_checks  [string];
  int                          group_errors  [string];

  kb_vpu u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cmd_all_clear_i        (clear),
      .cmd_vpu_post_valid_i   (post_valid),
      .cmd_vpu_post_i         (post),
      .cmd_vpu_post_ready_o   (post_ready),
      .dma_spad_wr_valid_i    (wr_valid),
      .dma_spad_wr_i          (wr),
      .vpu_acc_rd_valid_o     (rd_valid),
      .vpu_acc_rd_buffer_o    (rd_buffer),
      .vpu_acc_rd_pixel_o     (rd_pixel),
      .acc_vpu_rd_data_i      (rd_data),
      .vpu_dma_store_valid_o  (store_valid),
      .vpu_dma_store_o        (store),
      .vpu_dma_store_ready_i  (store_ready),
      .vpu_cmd_c_free_o       (c_free),
      .vpu_cmd_c_free_buffer_o(c_free_buffer),
      .vpu_cmd_p_free_o       (p_free),
      .vpu_cmd_p_free_buffer_o(p_free_buffer),
      .vpu_agen_ofs_wr_valid_o(ofs_wr_valid),
      .vpu_agen_ofs_wr_o      (ofs_wr),
      .vpu_cmd_o_ready_o      (o_ready)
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

  // requantization of one channel, from the rules, in 64-bit arithmetic
  function automatic int requantize(logic [31:0] acc, param_t param, kb_post_t instr);
    int value;
    longint product;
    longint rounded;
    longint result;
    longint low;
    value   = int'(acc + param.bias);
    product = longint'(value) * longint'({16'b0, param.mult});
    if (param.shift == 0) begin
      rounded = product;
    end else begin
      rounded = (product + (longint'(1) <<< (param.shift - 1))) >>> param.shift;
    end
    result = rounded + longint'(signed'(instr.out_zero_point));
    low = longint'(signed'(instr.clip_min));
    if (instr.relu && longint'(signed'(instr.out_zero_point)) > low) begin
      low = longint'(signed'(instr.out_zero_point));
    end
    if (result < low) begin
      result = low;
    end
    if (result > longint'(signed'(instr.clip_max))) begin
      result = longint'(signed'(instr.clip_max));
    end
    return int'(result);
  endfunction

  function automatic logic [ActWordW-1:0] output_word(kb_post_t instr, int group, int base_x,
                                                      int base_y);
    logic [ActWordW-1:0] word;
    int window_w;
    int window_h;
    int best;
    int value;
    int pixel;
    window_w = (instr.pool == Pool1x2 || instr.pool == Pool2x2) ? 2 : 1;
    window_h = (instr.pool == Pool2x1 || instr.pool == Pool2x2) ? 2 : 1;
    for (int lane = 0; lane < ChanPerGroup; lane++) begin
      best = -1000;
      for (int y = 0; y < window_h; y++) begin
        for (int x = 0; x < window_w; x++) begin
          pixel = (base_y + y) * int'(instr.tile_w) + base_x + x;
          value = requantize(
              acc_model[instr.c_buffer][pixel][16*group+lane],
              param_model[instr.p_buffer][16*group+lane],
              instr
          );
          if (value > best) begin
            best = value;
          end
        end
      end
      word[8*lane+:8] = 8'(best);
    end
    return word;
  endfunction

  // expected store stream of one POST
  function automatic void expect_post(kb_post_t instr, string name);
    int window_w;
    int window_h;
    int out_w;
    int out_h;
    int groups;
    expect_t item;
    window_w = (instr.pool == Pool1x2 || instr.pool == Pool2x2) ? 2 : 1;
    window_h = (instr.pool == Pool2x1 || instr.pool == Pool2x2) ? 2 : 1;
    out_w = int'(instr.tile_w) / window_w;
    out_h = int'(instr.tile_h) / window_h;
    groups = int'(instr.groups);
    item.group = name;
    if (instr.pixel_major) begin
      for (int y = 0; y < out_h; y++) begin
        for (int x = 0; x < out_w; x++) begin
          for (int g = 0; g < groups; g++) begin
            item.data = output_word(instr, g, x * window_w, y * window_h);
            item.last = (y == out_h - 1) && (x == out_w - 1) && (g == groups - 1);
            expected.push_back(item);
          end
        end
      end
    end else begin
      for (int g = 0; g < groups; g++) begin
        for (int y = 0; y < out_h; y++) begin
          for (int x = 0; x < out_w; x++) begin
            item.data = output_word(instr, g, x * window_w, y * window_h);
            item.last = (y == out_h - 1) && (x == out_w - 1) && (g == groups - 1);
            expected.push_back(item);
          end
        end
      end
    end
  endfunction

  // accumulator read port, data the cycle after
  initial begin
    forever begin
      @(posedge clk);
      if (rd_valid) begin
        rd_data <= acc_model[rd_buffer][rd_pixel];
      end else begin
        rd_data <= 'x;
      end
    end
  end

  // store sink with random backpressure, and the release events
  initial begin
    expect_t item;
    forever begin
      @(posedge clk);
      if (rst_n && store_valid && store_ready && !discard) begin
        words_seen++;
        if (expected.size() == 0) begin
          count("vpu.unexpected_word", 1'b0);
        end else begin
          item = expected.pop_front();
          count(item.group, (store.data === item.data) && (store.last === item.last));
          if (((store.data !== item.data) || (store.last !== item.last))
              && group_errors[item.group] < 4) begin
            $display("vpu: ERROR %s got %h/%0d expected %h/%0d", item.group, store.data,
                     store.last, item.data, item.last);
          end
        end
      end
      if (rst_n && store_valid && !store_ready) begin
        stall_cycles++;
      end
      if (rst_n && c_free) begin
        c_free_count[c_free_buffer]++;
        c_busy[c_free_buffer] = 1'b0;
      end
      if (rst_n && p_free) begin
        p_free_count[p_free_buffer]++;
        p_busy[p_free_buffer] = 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      store_ready = ($urandom_range(99) < ready_percent);
    end
  end

  function automatic kb_post_t random_post(int index);
    kb_post_t instr;
    int pixels_max;
    instr = '0;
    instr.c_buffer = 1'(index);
    instr.p_buffer = 1'(index / 2);
    instr.pool = kb_pool_e'($urandom_range(3));
    if ($urandom_range(2) == 0) begin
      instr.pool = PoolNone;
    end
    instr.tile_w = 8'($urandom_range(16, 1));
    pixels_max   = TilePixels / int'(instr.tile_w);
    instr.tile_h = 8'($urandom_range(pixels_max, 1));
    if ($urandom_range(5) == 0) begin
      instr.tile_w = 8'(TilePixels / 8);
      instr.tile_h = 8'(8);
    end
    if (instr.pool == Pool1x2 || instr.pool == Pool2x2) begin
      instr.tile_w = (instr.tile_w == 8'd1) ? 8'd2 : {instr.tile_w[7:1], 1'b0};
    end
    if (instr.pool == Pool2x1 || instr.pool == Pool2x2) begin
      instr.tile_h = (instr.tile_h == 8'd1) ? 8'd2 : {instr.tile_h[7:1], 1'b0};
    end
    while (int'(instr.tile_w) * int'(instr.tile_h) > TilePixels) begin
      instr.tile_h -= (instr.pool == Pool2x1 || instr.pool == Pool2x2) ? 8'd2 : 8'd1;
    end
    instr.groups = 2'($urandom_range(2, 1));
    instr.last_group_channels = 5'd16;
    instr.pixel_major = 1'($urandom_range(1));
    instr.relu = 1'($urandom_range(1));
    instr.out_zero_point = 8'($urandom_range(40)) - 8'd20;
    instr.clip_min = ($urandom_range(3) == 0) ? 8'($urandom_range(60)) - 8'd100 : 8'h80;
    instr.clip_max = ($urandom_range(3) == 0) ? 8'($urandom_range(100)) : 8'h7f;
    return instr;
  endfunction

  function automatic param_t random_param();
    param_t param;
    param.bias = ($urandom_range(3) == 0) ? $urandom : 32'($urandom_range(2000)) - 32'd1000;
    param.mult = 16'($urandom);
    case ($urandom_range(
        5
    ))
      0: param.shift = 6'd0;
      1: param.shift = 6'($urandom_range(63, 40));
      default: param.shift = 6'($urandom_range(30, 14));
    endcase
    return param;
  endfunction

  function automatic logic [31:0] random_acc(int channel);
    if (acc_mode == 1) begin
      return (channel % 2 == 0) ? 32'h7fff_ffff : 32'h8000_0000;
    end
    case ($urandom_range(
        3
    ))
      0: return $urandom;
      1: return 32'($urandom_range(4000)) - 32'd2000;
      default: return 32'($urandom_range(200000)) - 32'd100000;
    endcase
  endfunction

  // parameters through the DMA write port, one word a cycle with gaps
  task automatic load_params(bit buffer);
    param_t param[2];
    for (int w = 0; w < ParWords; w++) begin
      param[0] = random_param();
      param[1] = random_param();
      param_model[buffer][2*w] = param[0];
      param_model[buffer][2*w+1] = param[1];
      @(negedge clk);
      while ($urandom_range(
          3
      ) == 0) begin
        wr_valid = 1'b0;
        @(negedge clk);
      end
      wr_valid = 1'b1;
      wr = '0;
      wr.dst = DstPar;
      wr.bank = ActBankW'(buffer);
      wr.addr = 11'(w);
      wr.data[127:0] = {
        8'($urandom),
        2'b0,
        param[1].shift,
        param[1].mult,
        param[1].bias,
        8'($urandom),
        2'b0,
        param[0].shift,
        param[0].mult,
        param[0].bias
      };
    end
    @(negedge clk);
    wr_valid = 1'b0;
    wr.dst   = DstAct;
  endtask

  task automatic issue_post(kb_post_t instr, string name);
    while (c_busy[instr.c_buffer]) begin
      @(negedge clk);
    end
    for (int p = 0; p < TilePixels; p++) begin
      for (int c = 0; c < ArrayCols; c++) begin
        acc_model[instr.c_buffer][p][c] = random_acc(c);
      end
    end
    while (p_busy[instr.p_buffer]) begin
      @(negedge clk);
    end
    load_params(instr.p_buffer);
    expect_post(instr, name);
    c_busy[instr.c_buffer] = 1'b1;
    p_busy[instr.p_buffer] = 1'b1;
    posts_issued[instr.c_buffer]++;
    param_posts[instr.p_buffer]++;
    @(negedge clk);
    post_valid = 1'b1;
    post = instr;
    @(posedge clk);
    while (!post_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  function automatic string post_name(kb_post_t instr);
    string pool_name;
    case (instr.pool)
      Pool1x2: pool_name = "pool1x2";
      Pool2x1: pool_name = "pool2x1";
      Pool2x2: pool_name = "pool2x2";
      default: pool_name = "nopool";
    endcase
    return $sformatf("vpu.%s.%s", instr.pixel_major ? "pixel_major" : "group_major", pool_name);
  endfunction

  initial begin
    int seed;
    int passed;
    int failed;
    kb_post_t instr;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    words_seen = 0;
    acc_mode = 0;
    stall_cycles = 0;
    ready_percent = 100;
    discard = 1'b0;
    clear = 1'b0;
    post_valid = 1'b0;
    post = '0;
    wr_valid = 1'b0;
    wr = '0;
    store_ready = 1'b1;
    for (int b = 0; b < 2; b++) begin
      c_busy[b] = 1'b0;
      p_busy[b] = 1'b0;
      c_free_count[b] = 0;
      p_free_count[b] = 0;
      posts_issued[b] = 0;
      param_posts[b] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the first two POSTs read the largest and smallest sums
    for (int n = 0; n < Posts; n++) begin
      ready_percent = (n < 20) ? 100 : int'($urandom_range(100, 30));
      acc_mode = (n < 2) ? 1 : 0;
      instr = random_post(n);
      if (n == ClearPost) begin
        instr.tile_w = 8'd16;
        instr.tile_h = 8'd8;
        instr.pool   = PoolNone;
        instr.groups = 2'd2;
      end
      issue_post(instr, post_name(instr));
      if (n == ClearPost) begin
        // a clear in the middle of a drain drops the rest of it
        repeat (40) @(negedge clk);
        clear   = 1'b1;
        discard = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        expected.delete();
        c_busy[0] = 1'b0;
        c_busy[1] = 1'b0;
        p_busy[0] = 1'b0;
        p_busy[1] = 1'b0;
        @(negedge clk);
        discard = 1'b0;
        count("vpu.clear_idles", post_ready && !store_valid && !rd_valid);
      end
    end

    ready_percent = 100;
    while (expected.size() != 0 || c_busy[0] || c_busy[1] || p_busy[0] || p_busy[1]) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);

    // the POST cut by the clear releases nothing
    count("vpu.c_free_events",
          c_free_count[ClearPost % 2] == posts_issued[ClearPost % 2] - 1
          && c_free_count[1 - ClearPost % 2] == posts_issued[1 - ClearPost % 2]);
    count("vpu.p_free_events",
          p_free_count[(ClearPost / 2) % 2]
          == param_posts[(ClearPost / 2) % 2] - 1 && p_free_count[1 - (ClearPost / 2) % 2]
          == param_posts[1 - (ClearPost / 2) % 2]);
    count("vpu.no_offset_ready", !o_ready);
    $display("vpu: %0d words, %0d stall cycles, c free %0d/%0d, p free %0d/%0d", words_seen,
             stall_cycles, c_free_count[0], c_free_count[1], p_free_count[0], p_free_count[1]);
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
    $display("vpu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
