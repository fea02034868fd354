module tb_kb_gather;
  import kb_pkg::*;
  import kb_gather_pkg::*;

  localparam longint StallLimit = 4000;
  localparam longint AddrMask = (64'd1 << LineAddrW) - 1;

  typedef struct {
    int                 id;
    bit                 hit;
    int                 y0;
    int                 x0;
    int                 group;
    bit [3:0]           in_image;
    bit [3:0]           corner_valid;
    bit                 replay;
    bit                 pass_start;
    bit                 attn;
    bit                 point_last;
    int                 points;
    bit                 instr_last;
    kb_act_lane_t [3:0] lane;
    longint             base;
    longint             row;
    longint             grp;
  } sample_info_t;

  typedef struct {
    int     tag;
    bit     beat;
    longint addr;
    longint due;
  } bus_beat_t;

  // layer geometry of a stream
  typedef struct {
    int     in_w;
    int     in_h;
    int     groups;
    longint base;
    longint row;
    longint grp;
  } layer_t;

  logic                                         clk;
  logic                                         rst_n;
  logic                                         clear;
  logic                                         abort;

  logic                                         in_valid;
  kb_sample_t                                   in_sample;
  kb_gather_line_t                              in_line;
  logic                                         in_ready;
  logic                                         spad_valid;
  logic                                         spad_buffer;
  kb_act_lane_t    [         3:0]               spad_lane;
  kb_act_lane_t    [         3:0]               spad_lane_q;
  logic                                         spad_buffer_q;
  logic            [         3:0][ActWordW-1:0] spad_data;
  logic                                         popped_q;
  logic            [ 2*FracW-1:0]               popped_frac_q;
  logic                                         frac_valid;
  kb_blend_frac_t                               frac;
  logic                                         interp_valid;
  kb_blend_in_t                                 interp;
  logic                                         wgt_ready;
  logic                                         pass_pop;
  logic                                         a_free;
  logic                                         a_free_buffer;
  kb_stall_t                                    stall;

  logic                                         req_valid;
  logic            [AxiAddrW-1:0]               req_addr;
  logic                                         req_beats;
  logic            [LineTagW-1:0]               req_tag;
  logic                                         req_ready;
  logic                                         beat_valid;
  logic            [LineTagW-1:0]               beat_tag;
  logic                                         beat_beat;
  logic            [ActWordW-1:0]               beat_data;

  // testbench state
  sample_info_t                                 pending        [                    $];
  sample_info_t                                 in_flight      [                    $];
  sample_info_t                                 in_queue       [                    $];
  sample_info_t                                 popped         [                    $];
  bus_beat_t                                    bus            [                    $];
  int                                           live_count     [string];
  int                                           expect_request [string];
  bit                                           tag_on_bus     [LinePools*PoolEntries];
  longint                                       cycle;
  longint                                       last_progress;
  int                                           errors;
  int                                           requests;
  int                                           misses_out;
  int                                           next_id;
  int                                           input_percent;
  int                                           weight_percent;
  int                                           start_percent;
  int                                           replay_percent;
  int                                           out_of_order;
  int                                           stall_count    [                    4];
  int                                           ready_percent;
  int                                           latency_min;
  int                                           latency_max;
  bit                                           dma_stop;
  bit                                           dma_discard;
  int                                           passed;
  int                                           failed;

  kb_gather u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (clear),
      .cmd_all_abort_i           (abort),
      .agen_gather_sample_valid_i(in_valid),
      .agen_gather_sample_i      (in_sample),
      .agen_gather_line_i        (in_line),
      .agen_gather_sample_ready_o(in_ready),
      .gather_spad_rd_valid_o    (spad_valid),
      .gather_spad_rd_buffer_o   (spad_buffer),
      .gather_spad_rd_lane_o     (spad_lane),
      .spad_gather_rd_data_i     (spad_data),
      .gather_interp_frac_valid_o(frac_valid),
      .gather_interp_frac_o      (frac),
      .gather_interp_valid_o     (interp_valid),
      .gather_interp_o           (interp),
      .seq_gather_wgt_ready_i    (wgt_ready),
      .gather_seq_pass_pop_o     (pass_pop),
      .gather_cmd_a_free_o       (a_free),
      .gather_cmd_a_free_buffer_o(a_free_buffer),
      .gather_dma_line_valid_o   (req_valid),
      .gather_dma_line_addr_o    (req_addr),
      .gather_dma_line_beats_o   (req_beats),
      .gather_dma_line_tag_o     (req_tag),
      .gather_dma_line_ready_i   (req_ready),
      .dma_gather_line_valid_i   (beat_valid),
      .dma_gather_line_tag_i     (beat_tag),
      .dma_gather_line_beat_i    (beat_beat),
      .dma_gather_line_data_i    (beat_data),
      .gather_host_stall_o       (stall)
  );

  // The queue's input and the pop are internal, and the line bookkeeping below follows them.
  logic       queue_push;
  kb_sample_t queue_sample;
  logic       queue_pop;
  kb_sample_t queue_head;

  assign queue_push   = u_dut.miss_queue_valid && u_dut.miss_queue_ready;
  assign queue_sample = u_dut.miss_queue_sample;
  assign queue_pop    = u_dut.pop;
  assign queue_head   = u_dut.head;

  // collisions that the protocol models found, counted on the miss engine's own signals
  int case_count[5];

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (u_dut.u_miss.valid_q2 && u_dut.u_miss.free_q3 && (|u_dut.u_miss.bypass)) case_count[0]++;
      if (u_dut.u_miss.alloc_fire && u_dut.u_miss.alloc_miss
          && (|(u_dut.u_miss.new_line & u_dut.u_miss.alloc_q3.matched))) begin
        case_count[1]++;
      end
      for (int p = 0; p < LinePools; p++) begin
        if (u_dut.u_miss.line_merge[p] && u_dut.u_miss.line_release[p]
            && (u_dut.u_miss.alloc_q3.match[p] == u_dut.u_miss.head_slot.entry[p])) begin
          case_count[2]++;
        end
      end
      if (u_dut.u_miss.valid_q3 && u_dut.u_miss.alloc_miss && !u_dut.u_miss.free_slot_any) begin
        case_count[3]++;
      end
      if (u_dut.u_miss.valid_q3 && u_dut.u_miss.alloc_miss
          && (|(u_dut.u_miss.new_line & ~u_dut.u_miss.free_entry_any))) begin
        case_count[4]++;
      end
    end
  end

  // scratchpad: each enabled lane's word two cycles after the read, from the output register
  always_ff @(posedge clk) begin
    spad_buffer_q <= spad_buffer;
    for (int l = 0; l < 4; l++) begin
      spad_lane_q[l] <= spad_lane[l];
      spad_lane_q[l].en <= spad_valid && spad_lane[l].en;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      spad_data[l] <= spad_lane_q[l].en ?
          spad_word(spad_buffer_q, spad_lane_q[l].bank, spad_lane_q[l].addr) : '0;
    end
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

  // memory image: one 128-bit word per 16-byte address
  function automatic logic [ActWordW-1:0] memory_word(longint addr);
    logic [63:0] a;
    logic [63:0] h0;
    logic [63:0] h1;
    a  = 64'(addr & AddrMask);
    h0 = a * 64'h9e37_79b9_7f4a_7c15;
    h1 = (a ^ 64'h5bd1_e995) * 64'hc2b2_ae3d_27d4_eb4f;
    return {h0 ^ (h0 >> 29), h1 ^ (h1 >> 31)};
  endfunction

  function automatic logic [ActWordW-1:0] spad_word(logic buffer, logic [1:0] bank,
                                                    logic [ActAddrW-1:0] addr);
    return memory_word(longint'({1'b1, buffer, bank, addr}) << 24);
  endfunction

  function automatic longint pixel_addr(sample_info_t s, int y, int x);
    return (s.base + longint'(y) * s.row + longint'(s.group) * s.grp + longint'(x)) & AddrMask;
  endfunction

  function automatic string line_key(longint addr, bit [1:0] extent);
    return $sformatf("%0h/%0d", addr, extent);
  endfunction

  function automatic bit row_needed(sample_info_t s, int r);
    return !s.hit && (s.corner_valid[2*r] || s.corner_valid[2*r+1]);
  endfunction

  function automatic string row_key(sample_info_t s, int r);
    return line_key(pixel_addr(s, s.y0 + r, s.x0), s.in_image[2*r+:2]);
  endfunction

  function automatic void fail(string message);
    if (errors < 20) begin
      $display("  error at cycle %0d: %s", cycle, message);
    end
    errors++;
  endfunction

  // a sample at (y0, x0) of a layer; the window decides hit, corners by the fractions
  function automatic sample_info_t make_sample(layer_t layer, int y0, int x0, int group, bit hit,
                                               bit fx_zero, bit fy_zero);
    sample_info_t s;
    bit [3:0] weight_nonzero;
    s.id = next_id++;
    s.y0 = y0;
    s.x0 = x0;
    s.group = group;
    s.base = layer.base;
    s.row = layer.row;
    s.grp = layer.grp;
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        s.in_image[2*r+c] = (y0 + r >= 0) && (y0 + r < layer.in_h) && (x0 + c >= 0)
            && (x0 + c < layer.in_w);
      end
    end
    weight_nonzero = {!fx_zero && !fy_zero, !fy_zero, !fx_zero, 1'b1};
    s.corner_valid = s.in_image & weight_nonzero;
    s.hit = hit || (s.corner_valid == '0);
    s.replay = 1'b0;
    s.pass_start = ($urandom_range(99) < start_percent);
    s.attn = 1'b0;
    s.point_last = 1'b0;
    s.instr_last = 1'b0;
    // a hit reads its corners from four different banks
    for (int c = 0; c < 4; c++) begin
      s.lane[c].bank = 2'(c + int'(s.id));
      s.lane[c].addr = ActAddrW'($urandom());
      s.lane[c].en   = s.hit && s.corner_valid[c];
    end
    return s;
  endfunction

  // a replay step carries only its tag
  function automatic sample_info_t make_replay();
    sample_info_t s;
    s = '{default: 0};
    s.id = next_id++;
    s.hit = 1'b1;
    s.replay = 1'b1;
    s.pass_start = ($urandom_range(99) < start_percent);
    return s;
  endfunction

  // The sample's id travels in fields that the gather buffer passes on unchanged.
  function automatic void drive_sample(sample_info_t s);
    in_sample <= '0;
    in_line <= '0;
    in_valid <= 1'b1;
    in_sample.lane <= s.lane;
    in_sample.frac_x <= FracW'(s.id);
    in_sample.frac_y <= FracW'(s.id >> FracW);
    in_sample.mask <= 8'(s.id >> (2 * FracW));
    in_sample.pad_value <= 8'(s.id >> (2 * FracW + 8));
    in_sample.mask_en <= s.id[3];
    in_sample.integer_pos <= s.id[4];
    in_sample.corner_valid <= s.corner_valid;
    in_sample.pad <= (s.corner_valid == '0);
    in_sample.hit <= s.hit;
    in_sample.tag.pixel <= PixelW'(s.id >> 1);
    in_sample.tag.pass_start <= s.pass_start;
    in_sample.tag.replay <= s.replay;
    in_sample.tag.attn <= s.attn;
    in_sample.tag.point_last <= s.point_last;
    in_sample.tag.query_last_point <= QueryPointW'(s.points - 1);
    in_sample.tag.instr_last <= s.instr_last;
    in_line.y0 <= CoordW'(s.y0);
    in_line.x0 <= CoordW'(s.x0);
    in_line.group <= GroupW'(s.group);
    in_line.in_image <= s.in_image;
    in_line.in_base <= LineAddrW'(s.base);
    in_line.row_stride <= StrideW'(s.row);
    in_line.group_stride <= StrideW'(s.grp);
  endfunction

  function automatic int sample_id(kb_sample_t s);
    return int'({s.pad_value, s.mask, s.frac_y, s.frac_x});
  endfunction

  function automatic int blend_id(kb_blend_in_t s);
    return int'({s.pad_value, s.mask, s.frac_y, s.frac_x});
  endfunction

  function automatic void forget_all();
    pending.delete();
    in_flight.delete();
    in_queue.delete();
    popped.delete();
    bus.delete();
    live_count.delete();
    expect_request.delete();
    foreach (tag_on_bus[t]) tag_on_bus[t] = 1'b0;
  endfunction

  // environment, one step per rising edge
  always @(posedge clk) begin
    cycle++;
    popped_q <= queue_pop;
    popped_frac_q <= {queue_head.frac_y, queue_head.frac_x};
    if (!rst_n || clear) begin
      in_valid   <= 1'b0;
      req_ready  <= 1'b0;
      beat_valid <= 1'b0;
      wgt_ready  <= 1'b0;
    end else begin
      // input side
      if (in_valid && in_ready) begin
        in_flight.push_back(pending.pop_front());
        last_progress = cycle;
      end
      if (!in_valid || in_ready) begin
        if (pending.size() > 0 && ($urandom_range(99) < input_percent)) begin
          drive_sample(pending[0]);
        end else begin
          in_valid <= 1'b0;
        end
      end

      // corner words two cycles after the pop: line data for misses, scratchpad words for hits
      if (interp_valid) begin
        automatic sample_info_t s;
        if (popped.size() == 0) begin
          fail("interpolator input without a pop");
        end else begin
          s = popped.pop_front();
          if (blend_id(
                  interp
              ) != s.id || interp.tag.replay != s.replay || interp.mask_en != s.id[3] ||
                  interp.integer_pos != s.id[4]) begin
            fail($sformatf(
                 "sample %0d reached the interpolator, %0d expected", blend_id(interp), s.id));
          end
          for (int r = 0; r < 2; r++) begin
            for (int c = 0; c < 2; c++) begin
              automatic logic [ActWordW-1:0] want;
              want = s.hit ? spad_word(1'b0, s.lane[2*r+c].bank, s.lane[2*r+c].addr) :
                  memory_word(pixel_addr(s, s.y0 + r, s.x0 + c));
              if (s.corner_valid[2*r+c] && (interp.corner[2*r+c] !== want)) begin
                fail($sformatf("sample %0d corner %0d%0d data wrong", s.id, r, c));
              end
            end
          end
        end
      end
      for (int k = 0; k < 4; k++) if (stall[k]) stall_count[k]++;

      // samples into the queue: a line allocates exactly when no sample in the queue holds it
      if (queue_push) begin
        automatic sample_info_t s;
        if (in_flight.size() == 0) begin
          fail("sample out that never went in");
        end else begin
          s = in_flight.pop_front();
          if (sample_id(queue_sample) != s.id || queue_sample.hit != s.hit) begin
            fail($sformatf(
                 "sample %0d left the pipeline, %0d expected", sample_id(queue_sample), s.id));
          end
          for (int r = 0; r < 2; r++) begin
            if (row_needed(s, r)) begin
              automatic string key;
              key = row_key(s, r);
              if (!live_count.exists(key)) live_count[key] = 0;
              if (!expect_request.exists(key)) expect_request[key] = 0;
              if (live_count[key] == 0) expect_request[key]++;
            end
          end
          for (int r = 0; r < 2; r++) begin
            if (row_needed(s, r)) live_count[row_key(s, r)]++;
          end
          in_queue.push_back(s);
          if (!s.hit) misses_out++;
        end
      end

      // fractions in the cycle after the pop, a cycle ahead of the corner words
      if (frac_valid != popped_q) begin
        fail("fractions without a pop, or a pop without them");
      end
      if (frac_valid && ({frac.frac_y, frac.frac_x} != popped_frac_q)) begin
        fail("fractions after the pop differ from the head's");
      end

      // release
      if (queue_pop) begin
        automatic sample_info_t s;
        last_progress = cycle;
        if (in_queue.size() == 0) begin
          fail("pop from an empty queue");
        end else begin
          s = in_queue.pop_front();
          if (sample_id(queue_head) != s.id) begin
            fail($sformatf("sample %0d released, %0d expected", sample_id(queue_head), s.id));
          end
          for (int r = 0; r < 2; r++) begin
            if (row_needed(s, r)) live_count[row_key(s, r)]--;
          end
          popped.push_back(s);
        end
      end
      wgt_ready <= ($urandom_range(99) < weight_percent);

      // line requests
      if (req_valid && req_ready) begin
        automatic string key;
        automatic longint addr;
        automatic int tag;
        addr = longint'(req_addr) >> LineAlignW;
        tag  = int'(req_tag);
        requests++;
        if (req_addr[LineAlignW-1:0] != '0) fail("line address not aligned");
        if (tag_on_bus[tag]) fail($sformatf("tag %0d reused while on the bus", tag));
        tag_on_bus[tag] = 1'b1;
        if (req_beats) begin
          key = line_key(addr, 2'b11);
        end else if (expect_request.exists(
                line_key(addr, 2'b01)
            ) && expect_request[line_key(
                addr, 2'b01
            )] > 0) begin
          key = line_key(addr, 2'b01);
        end else begin
          key = line_key((addr - 1) & AddrMask, 2'b10);
        end
        if (!expect_request.exists(key) || expect_request[key] <= 0) begin
          fail($sformatf("line %s requested while held or never needed", key));
        end else begin
          expect_request[key]--;
        end
        for (int b = 0; b <= int'(req_beats); b++) begin
          automatic bus_beat_t beat;
          beat.tag  = tag;
          beat.beat = b[0];
          beat.addr = (addr + longint'(b)) & AddrMask;
          beat.due  = cycle + longint'($urandom_range(latency_max, latency_min));
          bus.push_back(beat);
        end
      end
      req_ready  <= !dma_stop && ($urandom_range(99) < ready_percent);

      // responses, any order, one beat a cycle
      beat_valid <= 1'b0;
      if (!dma_discard) begin
        automatic int due[$];
        foreach (bus[i]) if (bus[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick;
          automatic bus_beat_t beat;
          automatic bit last;
          pick = due[$urandom_range(due.size()-1)];
          beat = bus[pick];
          if (bus[0].tag != beat.tag) out_of_order++;
          bus.delete(pick);
          beat_valid <= 1'b1;
          beat_tag   <= LineTagW'(beat.tag);
          beat_beat  <= beat.beat;
          beat_data  <= memory_word(beat.addr);
          last = 1'b1;
          foreach (bus[i]) if (bus[i].tag == beat.tag) last = 1'b0;
          if (last) tag_on_bus[beat.tag] = 1'b0;
        end
      end
    end
  end

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    forget_all();
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_block();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    forget_all();
  endtask

  // weight_p is how often the weights are ready for a head that starts a pass
  task automatic set_traffic(int input_p, int weight_p, int ready_p, int lat_min, int lat_max);
    input_percent = input_p;
    weight_percent = weight_p;
    ready_percent = ready_p;
    latency_min = lat_min;
    latency_max = lat_max;
  endtask

  // run until every sample has left and every line has returned
  task automatic drain(string name);
    last_progress = cycle;
    while ((pending.size() + in_flight.size() + in_queue.size() + bus.size() > 0)
           && (cycle - last_progress < StallLimit)) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (pending.size() + in_flight.size() + in_queue.size() > 0) begin
      fail($sformatf(
           "%s stalled with %0d samples left",
           name,
           pending.size() + in_flight.size() + in_queue.size()
           ));
    end
    foreach (expect_request[key]) begin
      if (expect_request[key] != 0) begin
        fail($sformatf("line %s: %0d requests missing", key, expect_request[key]));
      end
    end
    if (req_valid) fail("line request left after the stream");
    if (popped.size() > 0)
      fail($sformatf("%0d samples never reached the interpolator", popped.size()));
  endtask

  task automatic finish_test(string name, string detail);
    if (errors == 0) begin
      $display("PASS %s (%s)", name, detail);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
      failed++;
    end
    errors = 0;
  endtask

  function automatic layer_t make_layer(int in_w, int in_h, int groups, longint base);
    layer_t layer;
    layer.in_w = in_w;
    layer.in_h = in_h;
    layer.groups = groups;
    layer.base = base & AddrMask;
    layer.row = longint'(in_w) + longint'($urandom_range(3));
    layer.grp = layer.row * (longint'(in_h) + longint'($urandom_range(2)));
    return layer;
  endfunction

  // random samples over a small image, so lines repeat often
  task automatic queue_random(layer_t layer, int count, int hit_percent);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(99) < replay_percent) begin
        pending.push_back(make_replay());
      end else begin
        pending.push_back(make_sample(
                          layer,
                          $urandom_range(
                              layer.in_h, 0
                          ) - 1,
                          $urandom_range(
                              layer.in_w, 0
                          ) - 1,
                          $urandom_range(
                              layer.groups - 1
                          ),
                          $urandom_range(
                              99
                          ) < hit_percent,
                          $urandom_range(
                              3
                          ) == 0,
                          $urandom_range(
                              3) == 0
                          ));
      end
    end
  endtask

  task automatic test_random_mixed();
    layer_t first;
    layer_t second;
    int start_reads;
    set_traffic(90, 80, 70, 4, 60);
    first = make_layer(12, 8, 2, 64'h00_1234_5670);
    second = make_layer(9, 7, 1, 64'hff_ffff_ff00);
    start_reads = requests;
    for (int k = 0; k < 8; k++) begin
      queue_random((k % 2 == 0) ? first : second, 400, 50);
    end
    drain("random_mixed");
    finish_test("gather.random_mixed", $sformatf(
                "3200 samples, %0d line reads", requests - start_reads));
  endtask

  task automatic test_random_replay();
    layer_t layer;
    int start_reads;
    set_traffic(90, 80, 70, 4, 60);
    replay_percent = 25;
    layer = make_layer(12, 8, 2, 64'h00_2234_5670);
    start_reads = requests;
    queue_random(layer, 2000, 50);
    drain("random_replay");
    replay_percent = 0;
    finish_test("gather.random_replay", $sformatf(
                "2000 samples, a quarter of them replayed, %0d line reads", requests - start_reads
                ));
  endtask

  task automatic test_random_misses();
    layer_t layer;
    int start_reads;
    set_traffic(100, 95, 90, 1, 30);
    layer = make_layer(20, 10, 4, 64'h3_0000_0000);
    start_reads = requests;
    queue_random(layer, 4000, 0);
    drain("random_misses");
    finish_test("gather.random_misses", $sformatf(
                "4000 misses, %0d line reads", requests - start_reads));
  endtask

  task automatic test_long_latency();
    layer_t layer;
    int start_order;
    set_traffic(100, 100, 100, 20, 400);
    layer = make_layer(64, 32, 2, 64'h10_0000_0000);
    start_order = out_of_order;
    queue_random(layer, 1500, 80);
    drain("long_latency");
    if (out_of_order == start_order) fail("no response came out of order");
    finish_test(
        "gather.long_latency", $sformatf(
        "1500 samples, latency 20 to 400, %0d beats out of order", out_of_order - start_order));
  endtask

  // the first sample after a clear misses and starts a pass
  task automatic test_first_miss();
    layer_t layer;
    sample_info_t s;
    int start_reads;
    int start_miss;
    set_traffic(100, 100, 100, 150, 200);
    clear_block();
    layer = make_layer(12, 12, 1, 64'h0_0500_0000);
    start_reads = requests;
    start_miss = stall_count[2];
    s = make_sample(layer, 4, 4, 0, 1'b0, 1'b0, 1'b0);
    s.pass_start = 1'b1;
    pending.push_back(s);
    for (int k = 0; k < 40; k++)
      pending.push_back(make_sample(layer, k % 10, 1, 0, 1'b1, 1'b0, 1'b0));
    drain("first_miss");
    if (requests - start_reads != 2)
      fail($sformatf("%0d line reads, 2 expected", requests - start_reads));
    if (stall_count[2] - start_miss < 140)
      fail($sformatf("only %0d miss stall cycles", stall_count[2] - start_miss));
    finish_test("gather.first_sample_miss", $sformatf(
                "%0d cycles counted as miss stalls", stall_count[2] - start_miss));
  endtask

  // A line that has arrived and is held by a waiting sample is shared by a later miss.
  task automatic test_merge_held();
    layer_t layer;
    sample_info_t s;
    int start_reads;
    int start_weight;
    set_traffic(100, 0, 100, 10, 40);
    start_percent = 100;
    layer = make_layer(12, 12, 1, 64'h0_0600_0000);
    start_reads = requests;
    start_weight = stall_count[1];
    s = make_sample(layer, 5, 3, 0, 1'b0, 1'b0, 1'b0);
    pending.push_back(s);
    repeat (200) @(posedge clk);
    if (bus.size() != 0 || requests - start_reads != 2)
      fail("the first miss's lines did not arrive");
    s.id = next_id++;
    pending.push_back(s);
    s = make_sample(layer, 6, 3, 0, 1'b0, 1'b0, 1'b0);
    pending.push_back(s);
    repeat (200) @(posedge clk);
    if (stall_count[1] - start_weight < 300)
      fail("the held head was not counted as a weight stall");
    weight_percent = 100;
    start_percent  = 12;
    drain("merge_held");
    if (requests - start_reads != 3)
      fail($sformatf("%0d line reads, 3 expected", requests - start_reads));
    finish_test("gather.merge_held_lines",
                "two misses on held lines, one on a held and a new line");
  endtask

  // Forty misses on distinct lines wait behind a head without weights, so the slots and both
  // line pools fill up together and the 33rd miss waits for a release.
  task automatic test_table_full();
    layer_t layer;
    sample_info_t s;
    int start_reads;
    set_traffic(100, 0, 100, 50, 150);
    start_percent = 0;
    layer = make_layer(64, 64, 1, 64'h0_0700_0000);
    start_reads = requests;
    s = make_sample(layer, 0, 0, 0, 1'b1, 1'b0, 1'b0);
    s.pass_start = 1'b1;
    pending.push_back(s);
    for (int k = 0; k < 40; k++) begin
      pending.push_back(make_sample(layer, 2 * (k / 8), 4 + 6 * (k % 8), 0, 1'b0, 1'b0, 1'b0));
    end
    repeat (400) @(posedge clk);
    if (requests - start_reads != 64) begin
      fail($sformatf("%0d line reads with the table full, 64 expected", requests - start_reads));
    end
    weight_percent = 100;
    start_percent  = 12;
    drain("table_full");
    if (requests - start_reads != 80) begin
      fail($sformatf("%0d line reads, 80 expected", requests - start_reads));
    end
    finish_test("gather.table_full", "32 slots and 64 lines held, 8 misses waiting");
  endtask

  // reads outstanding at an abort still return and are taken before the clear
  task automatic test_clear_after_responses();
    layer_t layer;
    int outstanding;
    set_traffic(100, 100, 100, 100, 300);
    start_percent = 12;
    layer = make_layer(16, 8, 2, 64'h7_1000_0000);
    queue_random(layer, 600, 30);
    repeat (250) @(posedge clk);
    outstanding = bus.size();
    if (outstanding < 16) fail($sformatf("only %0d beats outstanding at the abort", outstanding));
    input_percent = 0;
    dma_stop = 1'b1;
    abort = 1'b1;
    while (bus.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
    clear_block();
    abort = 1'b0;
    dma_stop = 1'b0;
    repeat (2) @(posedge clk);
    if (req_valid || u_dut.miss_queue_valid || u_dut.head_valid) fail("state left after the clear");
    set_traffic(100, 90, 90, 10, 100);
    queue_random(layer, 800, 30);
    drain("clear_after_responses");
    finish_test("gather.clear_after_responses", $sformatf(
                "%0d beats taken in the drain, then 800 samples", outstanding));
  endtask

  // a 3 x 3 kernel over an 8 x 4 tile: every tap of pixel 13 misses, its neighbours hit
  task automatic test_nine_taps();
    layer_t layer;
    int start_reads;
    set_traffic(100, 100, 100, 30, 200);
    layer = make_layer(16, 10, 1, 64'h0_8000_0000);
    start_reads = requests;
    for (int tap = 0; tap < 9; tap++) begin
      for (int p = 0; p < 32; p++) begin
        int py = p / 8;
        int px = p % 8;
        int y0 = (p == 13) ? 3 + 2 * (tap / 3) : py + tap / 3;
        int x0 = (p == 13) ? 1 + 2 * (tap % 3) : px + tap % 3;
        pending.push_back(make_sample(layer, y0, x0, 0, p != 13, 1'b0, 1'b0));
      end
    end
    drain("nine_taps");
    if (requests - start_reads != 18)
      fail($sformatf("%0d line reads, 18 expected", requests - start_reads));
    finish_test("gather.nine_taps_miss", "9 misses between 279 hits");
  endtask

  // the same miss twice in a row, then with a hit between: one read per line
  task automatic test_duplicates();
    layer_t layer;
    sample_info_t s;
    int start_reads;
    set_traffic(100, 100, 100, 40, 80);
    layer = make_layer(10, 10, 1, 64'h2_0000_0010);
    start_reads = requests;
    for (int k = 0; k < 6; k++) begin
      s = make_sample(layer, k, k, 0, 1'b0, 1'b0, 1'b0);
      pending.push_back(s);
      s.id = next_id++;
      pending.push_back(s);
      if (k % 2 == 1) pending.push_back(make_sample(layer, 0, 0, 0, 1'b1, 1'b0, 1'b0));
      s.id = next_id++;
      pending.push_back(s);
    end
    drain("duplicates");
    if (requests - start_reads != 12)
      fail($sformatf("%0d line reads, 12 expected", requests - start_reads));
    finish_test("gather.duplicate_lines", "6 line pairs shared by 3 samples each");
  endtask

  // corners across every edge: one-beat lines and lines that are not fetched
  task automatic test_image_edge();
    layer_t layer;
    int start_reads;
    int ys[3];
    int xs[3];
    set_traffic(100, 90, 80, 5, 50);
    layer = make_layer(6, 5, 1, 64'h0_0000_0100);
    ys = '{-1, 0, 4};
    xs = '{-1, 2, 5};
    start_reads = requests;
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < 3; j++) begin
        for (int f = 0; f < 4; f++) begin
          pending.push_back(make_sample(layer, ys[k], xs[j], 0, 1'b0, f[0], f[1]));
        end
      end
    end
    pending.push_back(make_sample(layer, -1, 5, 0, 1'b0, 1'b0, 1'b0));
    pending.push_back(make_sample(layer, 4, -1, 0, 1'b0, 1'b0, 1'b0));
    drain("image_edge");
    finish_test("gather.image_edge", $sformatf("38 samples, %0d line reads", requests - start_reads
                ));
  endtask

  // abort with reads on the bus: the DMA drains, then the clear, then a new stream
  task automatic test_abort();
    layer_t layer;
    int outstanding;
    int requests_at_abort;
    set_traffic(100, 100, 100, 100, 300);
    layer = make_layer(16, 8, 2, 64'h7_0000_0000);
    queue_random(layer, 600, 30);
    repeat (250) @(posedge clk);
    outstanding = bus.size();
    if (outstanding < 16) fail($sformatf("only %0d beats outstanding at the abort", outstanding));
    input_percent = 0;

    // The DMA still takes requests in the first cycles of the drain, so only the request
    // already offered may be taken.
    abort = 1'b1;
    requests_at_abort = requests;
    repeat (50) @(posedge clk);
    if (requests > requests_at_abort + 1) begin
      fail($sformatf("%0d line reads raised in the drain", requests - requests_at_abort));
    end
    dma_stop = 1'b1;
    dma_discard = 1'b1;
    repeat (270) @(posedge clk);
    bus.delete();
    clear_block();
    abort = 1'b0;
    dma_stop = 1'b0;
    dma_discard = 1'b0;
    repeat (2) @(posedge clk);
    if (req_valid || u_dut.miss_queue_valid || u_dut.head_valid) fail("state left after the clear");
    layer = make_layer(16, 8, 2, 64'h7_0000_0000);
    set_traffic(100, 90, 90, 10, 100);
    queue_random(layer, 800, 30);
    drain("abort");
    finish_test("gather.abort_outstanding", $sformatf(
                "%0d beats dropped, then 800 samples", outstanding));
  endtask

  // reset in mid-traffic, with the memory side reset too, then an access right after
  task automatic test_reset();
    layer_t layer;
    set_traffic(100, 80, 80, 20, 120);
    layer = make_layer(14, 9, 2, 64'h0_4000_0000);
    queue_random(layer, 400, 40);
    repeat (150) @(posedge clk);
    reset_block();
    queue_random(layer, 500, 40);
    drain("reset");
    finish_test("gather.reset_mid_traffic", "500 samples after the reset");
  endtask

  // Attention points of one COMPUTE: queries of L x P points, level by level, each level a
  // tensor of its own size at its own base and strides, all in one channel group.
  function automatic void queue_attention(layer_t levels[$], int points, int queries, int group,
                                          int hit_percent);
    for (int q = 0; q < queries; q++) begin
      for (int l = 0; l < levels.size(); l++) begin
        for (int p = 0; p < points; p++) begin
          sample_info_t s;
          s = make_sample(
              levels[l],
              $urandom_range(
                  levels[l].in_h, 0
              ) - 1,
              $urandom_range(
                  levels[l].in_w, 0
              ) - 1,
              group,
              $urandom_range(
                  99
              ) < hit_percent,
              $urandom_range(
                  3
              ) == 0,
              $urandom_range(
                  3) == 0
          );
          s.attn = 1'b1;
          s.point_last = (l == levels.size() - 1) && (p == points - 1);
          s.points = levels.size() * points;
          s.instr_last = s.point_last && (q == queries - 1);
          pending.push_back(s);
        end
      end
    end
  endfunction

  // misses on two levels with different bases, strides and sizes, in COMPUTEs of several groups
  task automatic test_attention_levels();
    layer_t levels[$];
    int start_reads;
    set_traffic(100, 90, 80, 10, 120);
    levels.push_back(make_layer(24, 12, 4, 64'h00_4000_0000));
    levels.push_back(make_layer(9, 5, 4, 64'h00_4000_2000));
    levels[1].row = 64'd37;
    levels[1].grp = 64'd411;
    start_reads   = requests;
    for (int c = 0; c < 6; c++) begin
      queue_attention(levels, 1 + c % 4, 40, c % 4, 30);
    end
    drain("attention_levels");
    finish_test("gather.attention_levels", $sformatf(
                "2 levels, 6 COMPUTEs of 40 queries, %0d line reads", requests - start_reads));
  endtask

  // A level whose memory is that of another level at a smaller size: lines of the two levels
  // with one address and extent are one line and are read once.
  task automatic test_attention_alias();
    layer_t levels[$];
    int start_reads;
    set_traffic(100, 100, 90, 20, 80);
    levels.push_back(make_layer(12, 8, 1, 64'h00_5000_0000));
    levels.push_back(levels[0]);
    levels[1].in_w = 7;
    levels[1].in_h = 5;
    start_reads = requests;
    queue_attention(levels, 4, 60, 0, 0);
    drain("attention_alias");
    finish_test("gather.attention_alias", $sformatf(
                "2 levels on one tensor, 60 queries, %0d line reads", requests - start_reads));
  endtask

  // Attention misses on distinct lines of two levels wait behind a head without weights, so
  // every slot and line entry is taken by an attention miss.
  task automatic test_attention_table_full();
    layer_t levels[2];
    sample_info_t s;
    int start_reads;
    bit all_slots;
    set_traffic(100, 0, 100, 50, 150);
    start_percent = 0;
    levels[0] = make_layer(64, 64, 1, 64'h0_0900_0000);
    levels[1] = make_layer(56, 30, 1, 64'h0_0980_0000);
    start_reads = requests;
    for (int k = 0; k < 42; k++) begin
      int l = (k / 3) % 2;
      int n = k / 6 * 3 + k % 3;
      s = make_sample(levels[l], 2 * (n / 8), 4 + 6 * (n % 8), 0, k == 0, 1'b0, 1'b0);
      s.pass_start = (k == 0);
      s.attn = 1'b1;
      s.point_last = (k % 6 == 5);
      s.points = 6;
      s.instr_last = (k == 41);
      pending.push_back(s);
    end
    all_slots = 1'b0;
    for (int t = 0; t < 400; t++) begin
      @(posedge clk);
      if (&u_dut.u_miss.slot_valid_q) all_slots = 1'b1;
    end
    if (!all_slots) fail("the slots were never all taken");
    if (requests - start_reads != 64) begin
      fail($sformatf("%0d line reads with the table full, 64 expected", requests - start_reads));
    end
    weight_percent = 100;
    start_percent  = 12;
    drain("attention_table_full");
    if (requests - start_reads != 82) begin
      fail($sformatf("%0d line reads, 82 expected", requests - start_reads));
    end
    finish_test("gather.attention_table_full",
                "32 slots and 64 lines held by attention misses, 9 waiting");
  endtask

  // every collision of the protocol models must have occurred in the run
  task automatic test_model_cases();
    string names[5];
    names = '{
        "allocation bypass",
        "freed match dropped",
        "merge with release",
        "slots full",
        "entries full"
    };
    foreach (case_count[k]) begin
      if (case_count[k] == 0) fail($sformatf("model case '%s' never reached", names[k]));
    end
    finish_test("gather.model_cases", $sformatf(
                "bypass %0d, freed match %0d, merge with release %0d, slots full %0d, entries full %0d",
                case_count[0],
                case_count[1],
                case_count[2],
                case_count[3],
                case_count[4]
                ));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("gather: seed %0d", seed);
    cycle = 0;
    errors = 0;
    requests = 0;
    misses_out = 0;
    next_id = 1;
    passed = 0;
    failed = 0;
    dma_stop = 1'b0;
    dma_discard = 1'b0;
    clear = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    req_ready = 1'b0;
    beat_valid = 1'b0;
    wgt_ready = 1'b0;
    start_percent = 12;
    replay_percent = 0;
    out_of_order = 0;
    foreach (stall_count[k]) stall_count[k] = 0;
    foreach (case_count[k]) case_count[k] = 0;
    set_traffic(100, 100, 100, 1, 10);
    forget_all();
    reset_block();

    test_random_mixed();
    test_random_misses();
    test_nine_taps();
    test_duplicates();
    test_image_edge();
    test_long_latency();
    test_first_miss();
    test_merge_held();
    test_table_full();
    test_random_replay();
    test_abort();
    test_clear_after_responses();
    test_reset();
    test_attention_levels();
    test_attention_alias();
    test_attention_table_full();

    test_model_cases();

    $display(
        "gather: %0d misses released, %0d line reads, stall cycles %0d empty, %0d miss, %0d weight, %0d hazard",
        misses_out, requests, stall_count[3], stall_count[2], stall_count[1], stall_count[0]);
    $display("gather: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
