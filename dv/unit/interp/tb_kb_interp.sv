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

  import "DPI-C" function int kb_interp_model_point(
    int c00,
    int c01,
    int c10,
    int c11,
    int valid,
    int fx,
    int fy,
    int weight
  );

  import "DPI-C" function real kb_interp_model_point_real(
    int c00,
    int c01,
    int c10,
    int c11,
    int valid,
    int fx,
    int fy,
    int weight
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
  localparam int PassPairs = 300;
  localparam int Queries = 3000;
  localparam int PointsMax = 16;
  // from the pop, one cycle of the gather read stage and the interpolator's two
  localparam int Latency = 3;
  localparam int ReplayWords = 2 * TilePixels;

  typedef logic [ActWordW-1:0] word_t;

  // one 16-channel sample as the model sees it
  typedef struct {
    word_t data;
    bit    blend;
    real   ideal[ChanPerGroup];
  } half_t;

  typedef struct {
    string                 group;
    longint                cycle;
    logic [2*ActWordW-1:0] data;
    kb_step_tag_t          tag;
    logic                  int4;
    half_t                 low;
    half_t                 high;
  } expect_t;

  logic           clk;
  logic           rst_n;
  logic           clear;
  logic           in_valid;
  kb_blend_in_t   in_sample;
  kb_blend_frac_t in_frac;
  logic           read_valid;
  kb_blend_in_t   read_sample;
  logic           out_valid;
  kb_act_vec_t    out_vec;

  expect_t        expected        [           $];
  longint         cycle;
  string          group;
  string          group_order     [           $];
  int             group_samples   [string];
  int             group_errors    [string];
  int             compared;
  longint         blend_channels;
  longint         within_one;
  longint         within_two;
  longint         beyond_two;
  real            worst_error;

  // model state of the replay RAM and the staging register
  word_t          replay_word     [ ReplayWords];
  bit             replay_known    [ ReplayWords];
  bit             low_pending;
  half_t          low_half;

  // model state of the point reducer
  bit             query_open;
  longint         query_sum       [ChanPerGroup];
  real            query_ideal     [ChanPerGroup];
  longint         queries_reduced;
  logic           query_c_buffer;

  kb_interp u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .gather_interp_frac_valid_i(in_valid),
      .gather_interp_frac_i      (in_frac),
      .gather_interp_valid_i     (read_valid),
      .gather_interp_i           (read_sample),
      .interp_mac_valid_o        (out_valid),
      .interp_mac_o              (out_vec)
  );

  assign in_frac = '{
          corner_valid: in_sample.corner_valid,
          frac_y: in_sample.frac_y,
          frac_x: in_sample.frac_x,
          mask: in_sample.mask,
          mask_en: in_sample.mask_en
      };

  // The inputs are driven as the gather buffer pops them. Its read stage, which a clear
  // empties, is modelled here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    read_sample <= in_sample;
  end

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
    sample.tag.attn = 1'b0;
    sample.tag.stage_low = 1'b0;
    sample.tag.replay = 1'b0;
    sample.tag.replay_write = 1'b0;
    sample.tag.acc_map_low = 1'b0;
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

  // A deformable step. Replay steps get random corner fields, which the interpolator
  // must ignore.
  function automatic kb_blend_in_t deform_sample(int pixel, bit pass_start, bit int4_layer,
                                                 bit stage_low, bit replay, bit replay_write);
    kb_blend_in_t sample;
    sample = random_sample();
    if (!replay) begin
      sample.pad = 1'b0;
    end
    sample.int4 = int4_layer ? 1'($urandom_range(1)) : 1'b0;
    sample.tag.pixel = PixelW'(pixel);
    sample.tag.pass_start = pass_start && !stage_low;
    sample.tag.stage_low = stage_low;
    sample.tag.acc_map_low = int4_layer;
    sample.tag.replay = replay;
    sample.tag.replay_write = replay_write;
    return sample;
  endfunction

  // An attention point: the weight a rides in the mask, and the reducer ignores the staging
  // meaning of acc_map_low. Points outside the level and at integer positions are common.
  function automatic kb_blend_in_t attention_point(int pixel, bit last, int points);
    kb_blend_in_t sample;
    sample = random_sample();
    sample.tag.pixel = PixelW'(pixel);
    sample.tag.c_buffer = query_c_buffer;
    sample.tag.first_pass = 1'b1;
    sample.tag.attn = 1'b1;
    sample.tag.point_last = last;
    sample.tag.query_last_point = QueryPointW'(points - 1);
    sample.tag.stage_low = 1'b0;
    sample.tag.replay = 1'b0;
    sample.tag.replay_write = 1'b0;
    sample.tag.acc_map_low = 1'($urandom_range(1));
    sample.int4 = 1'b0;
    sample.pad = 1'b0;
    sample.mask_en = 1'b1;
    case ($urandom_range(
        7
    ))
      0: sample.corner_valid = 4'h0;
      1: sample.corner_valid = 4'($urandom);
      default: sample.corner_valid = 4'hf;
    endcase
    if ($urandom_range(3) == 0) begin
      sample.frac_x = '0;
      sample.frac_y = '0;
    end
    sample.integer_pos = (sample.frac_x == '0) && (sample.frac_y == '0);
    return sample;
  endfunction

  // sample of one channel group from the arithmetic of the specification
  function automatic half_t half_of(kb_blend_in_t sample);
    half_t half;
    logic [7:0] corner_byte[4];
    half.data  = '0;
    half.blend = !sample.pad && !(sample.integer_pos && !sample.mask_en);
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      half.ideal[ch] = 0.0;
      for (int i = 0; i < 4; i++) begin
        corner_byte[i] = sample.corner[i][8*ch+:8];
      end
      if (sample.pad) begin
        half.data[8*ch+:8] = sample.pad_value;
      end else begin
        half.data[8*ch+:8] = 8'(kb_interp_model_int(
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
        half.ideal[ch] = kb_interp_model_real(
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
    return half;
  endfunction

  // second group of a standard INT4 step: an integer sample reads it in corner lane 1
  function automatic half_t upper_of(kb_blend_in_t sample);
    half_t half;
    half.data  = '0;
    half.blend = 1'b0;
    if (sample.int4 && sample.pad) begin
      half.data = {ChanPerGroup{sample.pad_value}};
    end else if (sample.int4 && sample.integer_pos && !sample.mask_en && sample.corner_valid[1]) begin
      half.data = sample.corner[1];
    end
    return half;
  endfunction

  function automatic int replay_address(kb_blend_in_t sample, bit odd);
    return 2 * int'(sample.tag.pixel) + int'(odd);
  endfunction

  // An attention point adds to its query, and the last point gives the reduced sample.
  function automatic void expect_point(kb_blend_in_t sample);
    expect_t item;
    logic [7:0] corner_byte[4];
    longint rounded;
    real ideal;
    if (!query_open) begin
      for (int ch = 0; ch < ChanPerGroup; ch++) begin
        query_sum[ch]   = 0;
        query_ideal[ch] = 0.0;
      end
    end
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      for (int i = 0; i < 4; i++) begin
        corner_byte[i] = sample.corner[i][8*ch+:8];
      end
      query_sum[ch] += longint'(kb_interp_model_point(
          int'(signed'(corner_byte[0])),
          int'(signed'(corner_byte[1])),
          int'(signed'(corner_byte[2])),
          int'(signed'(corner_byte[3])),
          int'(sample.corner_valid),
          int'(sample.frac_x),
          int'(sample.frac_y),
          sample.mask_en ? int'(sample.mask) : 256
      ));
      query_ideal[ch] += kb_interp_model_point_real(
          int'(signed'(corner_byte[0])),
          int'(signed'(corner_byte[1])),
          int'(signed'(corner_byte[2])),
          int'(signed'(corner_byte[3])),
          int'(sample.corner_valid),
          int'(sample.frac_x),
          int'(sample.frac_y),
          sample.mask_en ? int'(sample.mask) : 256
      );
    end
    query_open = !sample.tag.point_last;
    if (query_open) begin
      return;
    end
    item.group = group;
    item.cycle = cycle;
    item.tag = sample.tag;
    item.int4 = 1'b0;
    item.low.blend = 1'b1;
    item.high.blend = 1'b0;
    item.high.data = '0;
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      rounded = (query_sum[ch] + 2048) >>> 12;
      rounded = (rounded > 127) ? 127 : (rounded < -128) ? -128 : rounded;
      item.low.data[8*ch+:8] = 8'(rounded);
      ideal = query_ideal[ch];
      item.low.ideal[ch] = (ideal > 127.0) ? 127.0 : (ideal < -128.0) ? -128.0 : ideal;
    end
    item.data = {item.high.data, item.low.data};
    expected.push_back(item);
    queries_reduced++;
  endfunction

  // expected output of a step, taken in input order
  function automatic void expect_step(kb_blend_in_t sample);
    expect_t item;
    half_t   half;
    bit      odd;
    int      address;
    if (sample.tag.attn) begin
      expect_point(sample);
      return;
    end
    odd = sample.tag.acc_map_low && !sample.tag.stage_low;
    address = replay_address(sample, odd);
    if (sample.tag.replay) begin
      if (!replay_known[address]) begin
        $display("interp: ERROR testbench replays pixel %0d half %0d, which was not written",
                 sample.tag.pixel, odd);
        group_errors[group]++;
      end
      half.data  = replay_word[address];
      half.blend = 1'b0;
    end else begin
      half = half_of(sample);
    end
    if (sample.tag.replay_write) begin
      replay_word[address]  = half.data;
      replay_known[address] = 1'b1;
    end
    if (sample.tag.stage_low) begin
      low_pending = 1'b1;
      low_half = half;
      return;
    end
    item.group = group;
    item.cycle = cycle;
    item.tag   = sample.tag;
    if (odd) begin
      if (!low_pending) begin
        $display("interp: ERROR testbench sends an odd step without its stage_low step");
        group_errors[group]++;
      end
      low_pending = 1'b0;
      item.low = low_half;
      item.high = half;
      item.int4 = 1'b1;
    end else begin
      item.low  = half;
      item.high = upper_of(sample);
      item.int4 = sample.int4;
    end
    item.data = {item.high.data, item.low.data};
    expected.push_back(item);
  endfunction

  function automatic void forget_replay();
    for (int i = 0; i < ReplayWords; i++) begin
      replay_known[i] = 1'b0;
    end
    low_pending = 1'b0;
    query_open  = 1'b0;
  endfunction

  task automatic drive(kb_blend_in_t sample);
    @(negedge clk);
    in_valid  = 1'b1;
    in_sample = sample;
    expect_step(sample);
    @(negedge clk);
    in_valid  = 1'b0;
    in_sample = random_sample();
  endtask

  task automatic drive_stream(kb_blend_in_t sample, bit bubble);
    @(negedge clk);
    in_valid  = 1'b1;
    in_sample = sample;
    expect_step(sample);
    if (bubble) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  // a step whose result is stated by the test instead of the model
  task automatic drive_known(kb_blend_in_t sample, word_t result);
    @(negedge clk);
    in_valid  = 1'b1;
    in_sample = sample;
    expect_step(sample);
    expected[$].data[ActWordW-1:0] = result;
  endtask

  task automatic idle(int cycles);
    @(negedge clk);
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void account(half_t half, logic [ActWordW-1:0] data);
    real error;
    if (!half.blend) begin
      return;
    end
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      error = real'(signed'(data[8*ch+:8])) - half.ideal[ch];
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
  endfunction

  // output check, in order and at the fixed latency
  task automatic check_output();
    expect_t item;
    bit ok;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $display("interp: ERROR output with nothing expected at cycle %0d", cycle);
        group_errors[group]++;
      end else begin
        item = expected.pop_front();
        ok = (out_vec.data === item.data) && (out_vec.tag === item.tag)
            && (out_vec.int4 === item.int4) && (cycle - item.cycle == longint'(Latency));
        group_samples[item.group]++;
        if (!ok) begin
          group_errors[item.group]++;
          if (group_errors[item.group] < 4) begin
            $display("interp: ERROR sample from cycle %0d at cycle %0d: got %h expected %h",
                     item.cycle, cycle, out_vec.data, item.data);
          end
        end
        compared++;
        account(item.low, out_vec.data[ActWordW-1:0]);
        account(item.high, out_vec.data[2*ActWordW-1:ActWordW]);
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
    forget_replay();
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    forget_replay();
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

  // bubble before a step: 0 never, 1 sometimes, 2 always
  function automatic bit bubble_of(int mode);
    case (mode)
      0: return 1'b0;
      1: return ($urandom_range(2) == 0);
      default: return 1'b1;
    endcase
  endfunction

  // One pass over pixels 0 to pixels - 1. A deformable INT4 pixel takes a stage_low step
  // and its odd step.
  task automatic deform_pass(int pixels, bit int4_layer, bit replay, bit replay_write, int bubbles);
    for (int p = 0; p < pixels; p++) begin
      if (int4_layer) begin
        drive_stream(deform_sample(p, p == 0, 1'b1, 1'b1, replay, replay_write), bubble_of(bubbles
                     ));
      end
      drive_stream(deform_sample(p, p == 0, int4_layer, 1'b0, replay, replay_write), bubble_of(
                   bubbles));
    end
  endtask

  // the live pass of the pair's first group, then the replay pass of its second
  task automatic pass_pair(int pixels, bit int4_layer, int bubbles);
    deform_pass(pixels, int4_layer, 1'b0, 1'b1, bubbles);
    deform_pass(pixels, int4_layer, 1'b1, 1'b0, bubbles);
  endtask

  // One query of the given number of points, with bubbles as in bubble_of. Every point of
  // a query carries its pixel.
  task automatic attention_query(int pixel, int points, int bubbles);
    query_c_buffer = 1'($urandom_range(1));
    for (int k = 0; k < points; k++) begin
      drive_stream(attention_point(pixel, k == points - 1, points), bubble_of(bubbles));
    end
  endtask

  // An ROI bin: s x s samples weighted 256 / s^2, no weight for s = 1, and never the exact
  // pass-through, or one sample for a bin past w_r. Samples at integer positions are common.
  task automatic roi_bin(int pixel, int samples_log2, bit full, int bubbles);
    int points;
    points = full ? 1 << (2 * samples_log2) : 1;
    query_c_buffer = 1'($urandom_range(1));
    for (int k = 0; k < points; k++) begin
      kb_blend_in_t sample;
      sample = attention_point(pixel, k == points - 1, points);
      sample.tag.roi = 1'b1;
      sample.tag.acc_map_low = (samples_log2 != 0);
      sample.mask_en = (samples_log2 != 0);
      sample.mask = (samples_log2 != 0) ? 8'(256 >> (2 * samples_log2)) : 8'($urandom);
      sample.integer_pos = 1'b0;
      if (!full) begin
        sample.corner_valid = '0;
      end
      drive_stream(sample, bubble_of(bubbles));
    end
  endtask

  // a tile of queries with L x P points each
  task automatic attention_tile(int queries, int points, int bubbles);
    for (int q = 0; q < queries; q++) begin
      attention_query(q, points, bubbles);
    end
  endtask

  function automatic int random_points();
    case ($urandom_range(
        4
    ))
      0: return 1;
      1: return PointsMax;
      default: return int'($urandom_range(PointsMax, 1));
    endcase
  endfunction

  // sums at the edge of the clamp: every point of every query at one corner value
  task automatic attention_extremes();
    kb_blend_in_t sample;
    logic [7:0] value;
    for (int n = 0; n < DirectedRepeats; n++) begin
      value = ($urandom_range(1) != 0) ? 8'h7f : 8'h80;
      for (int k = 0; k < PointsMax; k++) begin
        sample = attention_point(n % TilePixels, k == PointsMax - 1, PointsMax);
        sample.corner_valid = 4'hf;
        sample.mask = 8'd255;
        for (int i = 0; i < 4; i++) begin
          sample.corner[i] = {ChanPerGroup{value}};
        end
        drive_stream(sample, 1'b0);
      end
    end
    idle(4);
  endtask

  function automatic int random_pass_length();
    case ($urandom_range(
        5
    ))
      0: return 1;
      1: return 2;
      2: return 3;
      3: return TilePixels;
      default: return int'($urandom_range(TilePixels, 1));
    endcase
  endfunction

  // mask scaling at its edges, with results worked out by hand
  task automatic mask_edges();
    kb_blend_in_t sample;
    logic [7:0] value;
    for (int n = 0; n < DirectedRepeats; n++) begin
      // mask 0 removes every corner
      sample = random_sample();
      sample.pad = 1'b0;
      sample.int4 = 1'b0;
      sample.corner_valid = 4'($urandom);
      sample.mask_en = 1'b1;
      sample.mask = 8'd0;
      drive_known(sample, '0);

      // without a mask the weights sum to exactly one, so equal corners pass unchanged
      sample = random_sample();
      sample.pad = 1'b0;
      sample.int4 = 1'b0;
      sample.corner_valid = 4'hf;
      sample.mask_en = 1'b0;
      sample.frac_x = FracW'($urandom_range(63, 1));
      sample.frac_y = FracW'($urandom);
      sample.integer_pos = 1'b0;
      value = 8'($urandom);
      for (int i = 0; i < 4; i++) begin
        sample.corner[i] = {ChanPerGroup{value}};
      end
      drive_known(sample, {ChanPerGroup{value}});

      // mask 255 at an integer position scales 4096 to 4080: 127 stays, -128 becomes -127
      sample.frac_x = '0;
      sample.frac_y = '0;
      sample.integer_pos = 1'b1;
      sample.mask_en = 1'b1;
      sample.mask = 8'd255;
      sample.corner[0] = {ChanPerGroup{8'h7f}};
      drive_known(sample, {ChanPerGroup{8'h7f}});
      sample.corner[0] = {ChanPerGroup{8'h80}};
      drive_known(sample, {ChanPerGroup{8'h81}});
      sample.corner[0] = {ChanPerGroup{8'h40}};
      drive_known(sample, {ChanPerGroup{8'h40}});
    end
    idle(4);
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
    queries_reduced = 0;
    blend_channels = 0;
    within_one = 0;
    within_two = 0;
    beyond_two = 0;
    worst_error = 0.0;
    forget_replay();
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
    start_group("interp.mask_edge_values");
    mask_edges();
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

    // replay of a live pass, back to back, with bubbles and one bubble per step
    start_group("interp.replay");
    for (int n = 0; n < PassPairs; n++) begin
      pass_pair(random_pass_length(), 1'b0, n % 3);
    end
    idle(4);

    // The replay step reads in the cycle in which the live step writes, so the word is
    // forwarded. With a bubble it comes from the RAM.
    start_group("interp.replay_one_pixel");
    for (int n = 0; n < DirectedRepeats; n++) begin
      pass_pair(1, 1'b0, 0);
    end
    for (int n = 0; n < DirectedRepeats; n++) begin
      pass_pair(1, 1'b0, 1);
    end
    idle(4);

    // deformable INT4 pixels with and without bubbles inside and between the pairs
    start_group("interp.staging");
    for (int n = 0; n < PassPairs / 3; n++) begin
      deform_pass(random_pass_length(), 1'b1, 1'b0, 1'b0, n % 3);
    end
    idle(4);

    start_group("interp.staging_replay");
    for (int n = 0; n < PassPairs / 3; n++) begin
      pass_pair(random_pass_length(), 1'b1, n % 3);
    end
    for (int n = 0; n < DirectedRepeats; n++) begin
      pass_pair(1, 1'b1, n % 2);
    end
    idle(4);

    // attention queries of one to sixteen points, with bubbles inside and between them
    start_group("interp.attention");
    for (int n = 0; n < Queries; n++) begin
      attention_query(n % TilePixels, random_points(), n % 3);
    end
    idle(4);

    start_group("interp.attention_one_point");
    attention_tile(TilePixels, 1, 0);
    attention_tile(TilePixels, 1, 1);
    idle(4);

    start_group("interp.attention_sixteen_points");
    attention_tile(TilePixels, PointsMax, 0);
    idle(4);

    start_group("interp.attention_extremes");
    attention_extremes();

    // a clear and a reset with a query open; the next query starts afresh
    start_group("interp.attention_clear");
    for (int n = 0; n < 20; n++) begin
      for (int k = 0; k < int'($urandom_range(PointsMax - 1, 1)); k++) begin
        drive_stream(attention_point(n, 1'b0, PointsMax), bubble_of(1));
      end
      if (n % 2 == 0) begin
        idle(int'($urandom_range(3)));
      end
      pulse_clear();
      attention_query(n, random_points(), 1);
    end
    drive_stream(attention_point(0, 1'b0, PointsMax), 1'b0);
    pulse_reset();
    attention_tile(8, random_points(), 1);
    idle(4);

    // ROI tiles of every s, bin_count past w_r among full bin_count, and deformable passes between them
    start_group("interp.roi_bins");
    for (int n = 0; n < 60; n++) begin
      int samples_log2;
      int bin_count;
      int width_bins;
      samples_log2 = n % 3;
      bin_count = int'($urandom_range(16, 1));
      width_bins = int'($urandom_range(bin_count));
      for (int bin = 0; bin < bin_count; bin++) begin
        roi_bin(bin, samples_log2, bin < width_bins, (n % 4 == 0) ? 0 : 1);
      end
      if (n % 10 == 9) begin
        pass_pair(random_pass_length(), 1'b0, 1);
      end
    end
    idle(4);

    // attention tiles between deformable passes
    start_group("interp.attention_mixed");
    for (int n = 0; n < 20; n++) begin
      attention_tile(int'($urandom_range(8, 1)), random_points(), 1);
      pass_pair(random_pass_length(), 1'(n % 2), 1);
      for (int s = 0; s < 8; s++) begin
        drive_stream(random_sample(), bubble_of(1));
      end
    end
    idle(4);

    // standard steps between deformable passes, and a clear inside a live pass
    start_group("interp.mixed_modes");
    for (int n = 0; n < 40; n++) begin
      for (int s = 0; s < 8; s++) begin
        drive_stream(random_sample(), bubble_of(1));
      end
      pass_pair(random_pass_length(), 1'(n % 2), 1);
      if (n == 20) begin
        deform_pass(5, 1'b1, 1'b0, 1'b1, 0);
        pulse_clear();
      end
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
    idle(4);

    start_group("interp.replay_after_reset");
    for (int n = 0; n < 20; n++) begin
      pass_pair(random_pass_length(), 1'(n % 2), n % 3);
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

    $display("interp: %0d attention queries reduced", queries_reduced);
    $display("interp: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
