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
    int                  bytes;
    logic                last;
  } expect_t;

  typedef struct {
    string               group;
    int                  post;
    logic [OfsAddrW-1:0] addr;
    logic [3:0]          strobe;
    logic [OfsWordW-1:0] data;
  } ofs_expect_t;

  localparam int RecordChannels = 27;
  localparam int RecordBytes = 48;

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

  acc_word_t                   acc_model        [ 2]     [TilePixels];
  param_t                      param_model      [ 2]     [ ArrayCols];
  expect_t                     expected         [ $];
  bit                          c_busy           [ 2];
  bit                          p_busy           [ 2];
  int                          c_free_count     [ 2];
  int                          p_free_count     [ 2];
  int                          posts_issued     [ 2];
  int                          param_posts      [ 2];
  int                          acc_mode;
  int                          words_seen;
  int                          stall_cycles;
  int                          ready_percent;
  bit                          discard;
  ofs_expect_t                 ofs_expected     [ $];
  int                          o_last_posts     [ $];
  int                          param_mode;
  int                          post_count;
  int                          o_ready_count;
  int                          knots            [65];
  bit                          segment_hit      [66];
  longint                      cycle;
  longint                      last_write_cycle;
  longint                      accept_cycle;
  longint                      measured_cycles;
  logic signed    [      15:0] sigmoid_in;
  logic           [       7:0] sigmoid_out;
  string                       group_order      [ $];
  int                          group_checks     [string];
  int                          group_errors     [string];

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

  // the sigmoid alone, swept over every input
  kb_sigmoid u_sigmoid (
      .value_i(sigmoid_in),
      .mask_o (sigmoid_out)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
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

  // knots from the formula of the specification, in double precision
  function automatic void make_knots();
    real value;
    for (int j = 0; j <= 64; j++) begin
      value = 256.0 / (1.0 + $exp(8.0 - real'(j) / 4.0)) + 0.5;
      knots[j] = int'($floor(value));
      if (knots[j] > 255) begin
        knots[j] = 255;
      end
    end
  endfunction

  // index 0 and 65 are the two saturated ends, 1 to 64 the segments
  function automatic int sigmoid_segment(int x);
    if (x < -512) begin
      return 0;
    end
    if (x >= 512) begin
      return 65;
    end
    return ((x + 512) >> 4) + 1;
  endfunction

  function automatic int spec_sigmoid(int x);
    int i;
    int u;
    if (x < -512) begin
      return 0;
    end
    if (x >= 512) begin
      return 255;
    end
    i = (x + 512) >> 4;
    u = (x + 512) - 16 * i;
    return knots[i] + (((knots[i+1] - knots[i]) * u + 8) >>> 4);
  endfunction

  // r of the offset output: requantization without zero point, ReLU or clip
  function automatic longint offset_r(logic [31:0] acc, param_t param);
    int value;
    longint product;
    value   = int'(acc + param.bias);
    product = longint'(value) * longint'({16'b0, param.mult});
    if (param.shift == 0) begin
      return product;
    end
    return (product + (longint'(1) <<< (param.shift - 1))) >>> param.shift;
  endfunction

  function automatic int record_channel_byte(int k);
    int j;
    j = k % RecordChannels;
    return RecordBytes * (k / RecordChannels) + ((j < 18) ? 2 * j : j + 18);
  endfunction

  function automatic int record_channel_end(int k);
    int j;
    j = k % RecordChannels;
    if (j < 18) begin
      return record_channel_byte(k) + 2;
    end
    if (j == RecordChannels - 1) begin
      return record_channel_byte(k) + 4;
    end
    return record_channel_byte(k) + 1;
  endfunction

  // bytes of one pixel's records that an offset-mode POST writes
  function automatic void offset_bytes(kb_post_t instr, int pixel, output byte unsigned bytes[192],
                                       output int first, output int stop);
    int groups;
    int channel_first;
    int channel_last;
    int relative;
    int buffer;
    int pbuffer;
    int position;
    longint r;
    int clamped;
    int mask;
    groups = 1 << instr.offset_groups_log2;
    channel_first = 32 * int'(instr.og_index);
    channel_last = channel_first + (instr.c_both ? 64 : 32) - 1;
    if (channel_last > RecordChannels * groups - 1) begin
      channel_last = RecordChannels * groups - 1;
    end
    foreach (bytes[b]) begin
      bytes[b] = 8'h00;
    end
    for (int k = channel_first; k <= channel_last; k++) begin
      relative = k / 32 - int'(instr.og_index);
      buffer = int'(instr.c_buffer) ^ relative;
      pbuffer = int'(instr.p_buffer) ^ relative;
      r = offset_r(acc_model[buffer][pixel][k%32], param_model[pbuffer][k%32]);
      clamped = (r > 32767) ? 32767 : (r < -32768) ? -32768 : int'(r);
      position = record_channel_byte(k);
      if (k % RecordChannels < 18) begin
        bytes[position]   = 8'(clamped);
        bytes[position+1] = 8'(clamped >>> 8);
      end else begin
        mask = spec_sigmoid(clamped);
        segment_hit[sigmoid_segment(clamped)] = 1'b1;
        bytes[position] = 8'(mask);
      end
    end
    first = record_channel_byte(channel_first);
    stop  = record_channel_end(channel_last);
  endfunction

  // Records go to the offset buffer word by word, record p * G + g at words 4r to 4r + 2,
  // or as a run of 16-byte elements to the store stream, in pixel raster order.
  function automatic void expect_offset_post(kb_post_t instr, string name);
    byte unsigned bytes[192];
    int first;
    int stop;
    int pixels;
    int groups;
    int position;
    expect_t item;
    ofs_expect_t write;
    groups = 1 << instr.offset_groups_log2;
    pixels = int'(instr.tile_w) * int'(instr.tile_h);
    for (int p = 0; p < pixels; p++) begin
      offset_bytes(instr, p, bytes, first, stop);
      if (instr.offsets_store) begin
        for (int e = first; e < stop; e += 16) begin
          item.group = name;
          item.data  = '0;
          item.bytes = (stop - e < 16) ? stop - e : 16;
          for (int b = 0; b < item.bytes; b++) begin
            item.data[8*b+:8] = bytes[e+b];
          end
          item.last = (p == pixels - 1) && (e + 16 >= stop);
          expected.push_back(item);
        end
      end else begin
        for (int w = first / 16; w <= (stop - 1) / 16; w++) begin
          write.group  = name;
          write.post   = post_count;
          write.addr   = OfsAddrW'(4 * (p * groups + w / 3) + w % 3);
          write.strobe = '0;
          write.data   = '0;
          for (int b = 0; b < 16; b++) begin
            position = 16 * w + b;
            if (position >= first && position < stop) begin
              write.data[8*b+:8] = bytes[position];
            end
          end
          for (int l = 0; l < 4; l++) begin
            write.strobe[l] = (16 * w + 4 * l >= first) && (16 * w + 4 * l + 4 <= stop);
          end
          ofs_expected.push_back(write);
        end
      end
    end
    if (!instr.offsets_store && instr.o_last) begin
      o_last_posts.push_back(post_count);
    end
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
    item.bytes = 16;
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
    bit ok;
    forever begin
      @(posedge clk);
      if (rst_n && store_valid && store_ready && !discard) begin
        words_seen++;
        if (expected.size() == 0) begin
          count("vpu.unexpected_word", 1'b0);
        end else begin
          item = expected.pop_front();
          ok   = (store.last === item.last);
          for (int b = 0; b < item.bytes; b++) begin
            if (store.data[8*b+:8] !== item.data[8*b+:8]) begin
              ok = 1'b0;
            end
          end
          count(item.group, ok);
          if (!ok && group_errors[item.group] < 4) begin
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

  // offset buffer writes, in order, compared under their strobes
  initial begin
    ofs_expect_t write;
    bit ok;
    forever begin
      @(posedge clk);
      if (rst_n && ofs_wr_valid && !discard) begin
        last_write_cycle = cycle;
        if (ofs_expected.size() == 0) begin
          count("vpu.offset.unexpected_write", 1'b0);
        end else begin
          write = ofs_expected.pop_front();
          ok = (ofs_wr.addr === write.addr) && (ofs_wr.strobe === write.strobe);
          for (int l = 0; l < 4; l++) begin
            if (write.strobe[l] && (ofs_wr.data[32*l+:32] !== write.data[32*l+:32])) begin
              ok = 1'b0;
            end
          end
          count(write.group, ok);
          if (!ok && group_errors[write.group] < 4) begin
            $display("vpu: ERROR %s got %h/%b/%h expected %h/%b/%h", write.group, ofs_wr.addr,
                     ofs_wr.strobe, ofs_wr.data, write.addr, write.strobe, write.data);
          end
        end
      end
      if (rst_n && o_ready && !discard) begin
        o_ready_count++;
        if (o_last_posts.size() == 0) begin
          count("vpu.offset.o_ready", 1'b0);
        end else begin
          ok = 1'b1;
          foreach (ofs_expected[i]) begin
            if (ofs_expected[i].post <= o_last_posts[0]) begin
              ok = 1'b0;
            end
          end
          count("vpu.offset.o_ready", ok);
          void'(o_last_posts.pop_front());
        end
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
    if (param_mode == 2) begin
      param.bias  = '0;
      param.mult  = 16'd1;
      param.shift = '0;
      return param;
    end
    if (param_mode == 1) begin
      param.bias  = 32'($urandom_range(4000)) - 32'd2000;
      param.mult  = 16'($urandom);
      param.shift = ($urandom_range(7) == 0) ? 6'd0 : 6'($urandom_range(30, 8));
      return param;
    end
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

  function automatic logic [31:0] random_acc(int pixel, int channel);
    if (acc_mode == 1) begin
      return (channel % 2 == 0) ? 32'h7fff_ffff : 32'h8000_0000;
    end
    // values from -540 to 539, so masks reach every sigmoid segment and both ends
    if (acc_mode == 2) begin
      return 32'(((pixel * 32 + channel) * 7) % 1080) - 32'd540;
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
        acc_model[instr.c_buffer][p][c] = random_acc(p, c);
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
    accept_cycle = cycle;
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  task automatic issue_offset_post(kb_post_t instr, string name);
    int buffers;
    buffers = instr.c_both ? 2 : 1;
    for (int i = 0; i < buffers; i++) begin
      while (c_busy[int'(instr.c_buffer)^i]) begin
        @(negedge clk);
      end
      for (int p = 0; p < TilePixels; p++) begin
        for (int c = 0; c < ArrayCols; c++) begin
          acc_model[int'(instr.c_buffer)^i][p][c] = random_acc(p, c);
        end
      end
    end
    for (int i = 0; i < buffers; i++) begin
      while (p_busy[int'(instr.p_buffer)^i]) begin
        @(negedge clk);
      end
      load_params(1'(int'(instr.p_buffer) ^ i));
    end
    expect_offset_post(instr, name);
    for (int i = 0; i < buffers; i++) begin
      c_busy[int'(instr.c_buffer)^i] = 1'b1;
      p_busy[int'(instr.p_buffer)^i] = 1'b1;
      posts_issued[int'(instr.c_buffer)^i]++;
      param_posts[int'(instr.p_buffer)^i]++;
    end
    post_count++;
    @(negedge clk);
    post_valid = 1'b1;
    post = instr;
    @(posedge clk);
    while (!post_ready) begin
      @(posedge clk);
    end
    accept_cycle = cycle;
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  // the POSTs of one offset layer tile: one for G = 1 and 2, two for G = 4
  task automatic issue_offset_tile(int groups_log2, bit to_store, int width, int height,
                                   bit measure = 1'b0);
    kb_post_t instr;
    string kind;
    string name;
    instr = '0;
    instr.offsets_mode = 1'b1;
    instr.offsets_store = to_store;
    instr.offset_groups_log2 = 2'(groups_log2);
    instr.c_both = (groups_log2 != 0);
    instr.c_buffer = instr.c_both ? 1'b0 : 1'($urandom_range(1));
    instr.p_buffer = instr.c_both ? 1'b0 : 1'($urandom_range(1));
    instr.tile_w = 8'(width);
    instr.tile_h = 8'(height);
    instr.groups = 2'd2;
    instr.last_group_channels = 5'd16;
    instr.pixel_major = 1'($urandom_range(1));
    instr.relu = 1'($urandom_range(1));
    instr.out_zero_point = 8'($urandom);
    instr.clip_min = 8'h80;
    instr.clip_max = 8'h7f;
    kind = to_store ? "store" : "buffer";
    name = $sformatf("vpu.offset.%s.g%0d", kind, 1 << groups_log2);
    instr.o_first = 1'b1;
    instr.o_last = (groups_log2 != 2);
    issue_offset_post(instr, name);
    if (measure) begin
      wait_idle();
      measured_cycles += last_write_cycle - accept_cycle;
    end
    if (groups_log2 == 2) begin
      instr.og_index = 2'd2;
      instr.o_first  = 1'b0;
      instr.o_last   = 1'b1;
      issue_offset_post(instr, name);
      if (measure) begin
        wait_idle();
        measured_cycles += last_write_cycle - accept_cycle;
      end
    end
  endtask

  task automatic random_offset_tile();
    int groups_log2;
    int width;
    int height;
    groups_log2 = $urandom_range(2);
    width = $urandom_range(12, 1);
    height = $urandom_range((TilePixels >> groups_log2) / width, 1);
    issue_offset_tile(groups_log2, 1'($urandom_range(3) == 0), width, height);
  endtask

  task automatic wait_idle();
    while (expected.size() != 0 || ofs_expected.size() != 0 || c_busy[0] || c_busy[1]
        || p_busy[0] || p_busy[1]) begin
      @(negedge clk);
    end
    repeat (12) @(negedge clk);
  endtask

  // Cycles per pixel of a full tile in offset mode, from each POST's acceptance to its last
  // write. The write port takes one word per cycle, so a pixel needs 3G cycles and one more
  // for the word that the two POSTs of G = 4 share.
  task automatic measure_offset_tile(int groups_log2);
    int pixels;
    int bound;
    pixels = TilePixels >> groups_log2;
    bound  = (groups_log2 == 2) ? 13 : 3 << groups_log2;
    wait_idle();
    measured_cycles = 0;
    issue_offset_tile(groups_log2, 1'b0, 16 >> groups_log2, 8, 1'b1);
    $display("vpu: offset mode G = %0d, %0d pixels in %0d cycles, %0.2f cycles per pixel",
             1 << groups_log2, pixels, measured_cycles, real'(measured_cycles) / real'(pixels));
    count($sformatf("vpu.offset.rate.g%0d", 1 << groups_log2),
          measured_cycles <= longint'(pixels * bound + 16 * (1 << groups_log2)));
  endtask

  // a clear early in a POST over both C buffers, before either is released
  task automatic clear_offset_post();
    wait_idle();
    issue_offset_tile(1, 1'b0, 8, 8);
    repeat (40) @(negedge clk);
    clear   = 1'b1;
    discard = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expected.delete();
    ofs_expected.delete();
    o_last_posts.delete();
    for (int b = 0; b < 2; b++) begin
      c_busy[b] = 1'b0;
      p_busy[b] = 1'b0;
      posts_issued[b]--;
      param_posts[b]--;
    end
    @(negedge clk);
    discard = 1'b0;
    count("vpu.offset.clear_idles", post_ready && !store_valid && !rd_valid && !ofs_wr_valid);
  endtask

  // a standard drain of a full tile keeps one word per cycle
  task automatic measure_standard_post();
    kb_post_t instr;
    longint   start;
    longint   cycles;
    wait_idle();
    param_mode = 0;
    instr = random_post(0);
    instr.tile_w = 8'd16;
    instr.tile_h = 8'd8;
    instr.pool = PoolNone;
    instr.groups = 2'd2;
    issue_post(instr, post_name(instr));
    start = accept_cycle;
    while (expected.size() != 0) begin
      @(negedge clk);
    end
    cycles = cycle - start;
    $display("vpu: standard drain, 256 words in %0d cycles", cycles);
    count("vpu.standard_rate", cycles <= 256 + 16);
  endtask

  task automatic sweep_sigmoid();
    bit ok;
    bit hit[66];
    int expected_mask;
    ok = 1'b1;
    for (int x = -32768; x <= 32767; x++) begin
      sigmoid_in = 16'(x);
      @(negedge clk);
      expected_mask = spec_sigmoid(x);
      hit[sigmoid_segment(x)] = 1'b1;
      if (int'(sigmoid_out) != expected_mask) begin
        if (ok) begin
          $display("vpu: ERROR sigmoid(%0d) = %0d, expected %0d", x, sigmoid_out, expected_mask);
        end
        ok = 1'b0;
      end
    end
    count("vpu.sigmoid.every_input", ok);
    for (int i = 0; i < 66; i++) begin
      count("vpu.sigmoid.segments_and_ends", hit[i]);
    end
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
    make_knots();
    sigmoid_in = '0;
    param_mode = 0;
    post_count = 0;
    o_ready_count = 0;
    last_write_cycle = 0;
    foreach (segment_hit[i]) begin
      segment_hit[i] = 1'b0;
    end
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
    wait_idle();

    measure_standard_post();

    // offset mode: the sigmoid sweep, every group count to the buffer and the store stream,
    // then offset and standard POSTs mixed under backpressure
    sweep_sigmoid();
    param_mode = 2;
    acc_mode   = 2;
    for (int g = 0; g < 3; g++) begin
      issue_offset_tile(g, 1'b0, 16 >> g, 8);
      issue_offset_tile(g, 1'b1, 16 >> g, 8);
    end
    param_mode = 1;
    acc_mode   = 0;
    for (int g = 0; g < 3; g++) begin
      measure_offset_tile(g);
    end
    clear_offset_post();
    for (int n = 0; n < 40; n++) begin
      ready_percent = int'($urandom_range(100, 30));
      if ($urandom_range(1) == 0) begin
        param_mode = 1;
        random_offset_tile();
      end else begin
        param_mode = 0;
        instr = random_post(n);
        issue_post(instr, post_name(instr));
      end
    end
    ready_percent = 100;
    wait_idle();
    for (int i = 0; i < 66; i++) begin
      count("vpu.offset.sigmoid_segments_reached", segment_hit[i]);
    end
    count("vpu.offset.o_ready_all", o_last_posts.size() == 0);

    // the POST cut by the clear releases nothing
    count("vpu.c_free_events",
          c_free_count[ClearPost % 2] == posts_issued[ClearPost % 2] - 1
          && c_free_count[1 - ClearPost % 2] == posts_issued[1 - ClearPost % 2]);
    count("vpu.p_free_events",
          p_free_count[(ClearPost / 2) % 2]
          == param_posts[(ClearPost / 2) % 2] - 1 && p_free_count[1 - (ClearPost / 2) % 2]
          == param_posts[1 - (ClearPost / 2) % 2]);
    $display("vpu: %0d words, %0d stall cycles, c free %0d/%0d, p free %0d/%0d, %0d offset ready",
             words_seen, stall_cycles, c_free_count[0], c_free_count[1], p_free_count[0],
             p_free_count[1], o_ready_count);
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
