module kb_vpu
  import kb_pkg::*;
  import kb_vpu_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     cmd_all_clear_i,
    input  logic                                     cmd_vpu_post_valid_i,
    input  kb_post_t                                 cmd_vpu_post_i,
    output logic                                     cmd_vpu_post_ready_o,
    input  logic                                     dma_spad_wr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kb_dma_wr_t                               dma_spad_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     vpu_acc_rd_valid_o,
    output logic                                     vpu_acc_rd_buffer_o,
    output logic           [   PixelW-1:0]           vpu_acc_rd_pixel_o,
    input  logic           [ArrayCols-1:0][AccW-1:0] acc_vpu_rd_data_i,
    output logic                                     vpu_dma_store_valid_o,
    output kb_store_word_t                           vpu_dma_store_o,
    input  logic                                     vpu_dma_store_ready_i,
    output logic                                     vpu_cmd_c_free_o,
    output logic                                     vpu_cmd_c_free_buffer_o,
    output logic                                     vpu_cmd_p_free_o,
    output logic                                     vpu_cmd_p_free_buffer_o,
    output logic                                     vpu_agen_ofs_wr_valid_o,
    output kb_ofs_wr_t                               vpu_agen_ofs_wr_o,
    output logic                                     vpu_cmd_o_ready_o
);

  localparam int unsigned Lanes = ChanPerGroup;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned DimCountW = 8;
  localparam int unsigned BaseW = PixelW + 1;
  localparam int unsigned GroupIndexW = 2;
  localparam int unsigned GapW = 2;

  // The partial result saturates to 18 bits, wide enough for the offsets' 16-bit clamp
  // after rounding. Any value beyond that clips or clamps the same way.
  localparam int unsigned SatW = 18;
  localparam int unsigned ClipW = SatW + 1;

  // split points of the two carry-select adds
  localparam int unsigned BiasLowW = AccW / 2;
  localparam int unsigned ProductLowW = ProductW / 2;

  // A credit returns ten cycles after its read, when the word leaves the queue, so ten
  // words keep the standard drain at one word per cycle.
  localparam int unsigned StoreDepth = 10;
  localparam int unsigned StoreCountW = $clog2(StoreDepth + 1);

  localparam logic signed [SatW-1:0] SatMax = {1'b0, {(SatW - 1) {1'b1}}};
  localparam logic signed [SatW-1:0] SatMin = {1'b1, {(SatW - 1) {1'b0}}};
  localparam logic signed [ClipW-1:0] OffsetMax = ClipW'(32767);
  localparam logic signed [ClipW-1:0] OffsetMin = -ClipW'(32768);

  // one output channel's parameters, bytes 0-7 of its half word
  typedef struct packed {
    logic [7:0]       reserved;
    logic [7:0]       shift;
    logic [MultW-1:0] mult;
    logic [AccW-1:0]  bias;
  } param_t;

  typedef param_t [ArrayCols-1:0] param_buffer_t;

  typedef struct packed {
    logic signed [ClipW-1:0] zero_point;
    logic signed [ClipW-1:0] low;
    logic signed [ClipW-1:0] high;
    logic signed [ClipW-1:0] low_shifted;
    logic signed [ClipW-1:0] high_shifted;
    logic                    empty;
  } clamp_t;

  typedef struct packed {
    logic         group;
    logic         p_buffer;
    logic         p_release;
    logic         window_first;
    logic         window_last;
    logic         relu;
    logic [7:0]   zero_point;
    logic [7:0]   clip_min;
    logic [7:0]   clip_max;
    kb_vpu_pack_t pack;
  } meta_t;

  // instruction and walker
  logic                                            busy_q;

  // The DMA drops the bytes of a short last group, and the first offset writer needs no
  // action here, so the post-processor reads neither field.
  /* verilator lint_off UNUSEDSIGNAL */
  kb_post_t                                        post_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            accept;
  logic                                            offsets;
  logic                                            to_store;
  logic                                            pixel_major;
  logic                                            pool_x;
  logic                                            pool_y;
  logic            [     DimCountW-1:0]            out_last_x;
  logic            [     DimCountW-1:0]            out_last_y;
  logic            [         BaseW-1:0]            row_step;
  logic            [ ChannelGroupW-1:0]            channel_first;
  logic            [ ChannelGroupW-1:0]            channel_stop;
  logic            [ ChannelGroupW-1:0]            channel_real_last;
  logic            [   GroupIndexW-1:0]            offset_group_last;
  logic            [   GroupIndexW-1:0]            group_last_index;
  logic                                            shifted;
  logic            [        PhaseW-1:0]            phase_d0;
  logic            [               1:0]            phase_words;
  logic                                            phase_tail;
  logic            [               1:0]            issue_words;
  logic            [               1:0]            reserve;
  logic                                            window_x_q;
  logic                                            window_y_q;
  logic            [     DimCountW-1:0]            out_x_q;
  logic            [     DimCountW-1:0]            out_y_q;
  logic            [   GroupIndexW-1:0]            group_q;
  logic            [         BaseW-1:0]            window_base_q;
  logic            [         BaseW-1:0]            row_base_q;
  logic            [          GapW-1:0]            gap_q;
  logic                                            window_x_last;
  logic                                            window_y_last;
  logic                                            window_last;
  logic                                            out_x_last;
  logic                                            out_y_last;
  logic                                            group_last;
  logic                                            final_read;
  logic                                            buffer_release;
  logic                                            second_buffer;
  logic                                            issue;
  logic            [        PixelW-1:0]            pixel_d0;
  meta_t                                           meta_d0;

  // store credits
  logic            [   StoreCountW-1:0]            store_reserved_q;
  logic                                            credit_ok;
  logic                                            store_push;
  logic                                            store_pop;
  kb_store_word_t                                  store_word;

  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            store_ready;
  logic            [   StoreCountW-1:0]            store_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // parameter buffers
  param_buffer_t                                   param_q           [    2];
  logic                                            param_write;

  // requantization pipeline
  logic            [               7:1]            valid_q;
  meta_t                                           meta_q            [  7:1];
  logic signed     [          AccW-1:0]            biased_q2         [Lanes];
  kb_vpu_product_t                                 product_q3        [Lanes];
  logic signed     [      ProductW-1:0]            product_q4        [Lanes];
  logic            [        ShiftW-1:0]            shift_q4          [Lanes];
  logic            [         Lanes-1:0]            shift_zero_q4;
  logic signed     [          SatW-1:0]            shifted_q5        [Lanes];
  logic            [         Lanes-1:0]            shift_zero_q5;
  clamp_t                                          clamp_q5;
  logic            [         Lanes-1:0][LaneW-1:0] result_q6;
  logic            [   ByteW*Lanes-1:0]            pooled_d6;
  logic            [         Lanes-1:0][      7:0] mask_d6;
  logic            [         Lanes-1:0]            mask_lanes_d6;
  logic            [         Lanes-1:0][LaneW-1:0] lane_q7;

  // record packing
  logic                                            pack_valid;
  logic                                            pack_out_valid;
  logic                                            pack_out_store;
  logic                                            pack_out_last;
  logic                                            pack_out_o_last;
  logic            [      OfsAddrW-1:0]            pack_out_addr;
  logic            [StrobesPerWord-1:0]            pack_out_strobe;
  logic            [      OfsWordW-1:0]            pack_out_data;

  // events
  logic                                            c_free_q;
  logic                                            c_free_buffer_q;
  logic                                            p_free_q;
  logic                                            p_free_buffer_q;
  logic                                            o_ready_q;

  // instruction register
  assign cmd_vpu_post_ready_o = !busy_q || (issue && final_read);
  assign accept = cmd_vpu_post_valid_i && cmd_vpu_post_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      busy_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
    end else if (issue && final_read) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_q <= '0;
    end else if (accept) begin
      post_q <= cmd_vpu_post_i;
    end
  end

  // window and tile shape, offset mode drains pixel by pixel without pooling
  assign offsets = post_q.offsets_mode;
  assign to_store = !offsets || post_q.offsets_store;
  assign pixel_major = post_q.pixel_major || offsets;
  assign pool_x = !offsets && ((post_q.pool == Pool1x2) || (post_q.pool == Pool2x2));
  assign pool_y = !offsets && ((post_q.pool == Pool2x1) || (post_q.pool == Pool2x2));
  assign out_last_x = (post_q.tile_w >> pool_x) - 1'b1;
  assign out_last_y = (post_q.tile_h >> pool_y) - 1'b1;
  assign row_step = pool_y ? BaseW'({post_q.tile_w, 1'b0}) : BaseW'(post_q.tile_w);

  // channel groups of 16 that hold real offset channels, 27 x G of them
  assign channel_first = {post_q.og_index, 1'b0};
  assign channel_stop = channel_first + (post_q.c_both ? ChannelGroupW'(3) : ChannelGroupW'(1));
  always_comb begin
    unique case (post_q.offset_groups_log2)
      2'd0:    channel_real_last = ChannelGroupW'(1);
      2'd1:    channel_real_last = ChannelGroupW'(3);
      default: channel_real_last = ChannelGroupW'(6);
    endcase
  end
  assign offset_group_last = GroupIndexW'(((channel_stop < channel_real_last) ? channel_stop
      : channel_real_last) - channel_first);
  assign group_last_index = offsets ? offset_group_last
      : ((post_q.groups == 2'd2) ? GroupIndexW'(1) : GroupIndexW'(0));

  assign window_x_last = window_x_q || !pool_x;
  assign window_y_last = window_y_q || !pool_y;
  assign window_last = window_x_last && window_y_last;
  assign out_x_last = (out_x_q == out_last_x);
  assign out_y_last = (out_y_q == out_last_y);
  assign group_last = (group_q == group_last_index);
  assign final_read = window_last && out_x_last && out_y_last && group_last;
  assign second_buffer = post_q.c_both && group_q[1];
  assign buffer_release = final_read
      || (post_q.c_both && window_last && out_x_last && out_y_last && (group_q == 2'd1));

  // words this read will push, and the cycles the next read must wait for them
  assign shifted = post_q.offsets_store && (post_q.og_index == 2'd2);
  assign phase_d0 = {shifted, post_q.offset_groups_log2, channel_first + ChannelGroupW'(group_q)};
  assign phase_words = kb_vpu_phase(phase_d0).words;
  assign phase_tail = kb_vpu_phase(phase_d0).tail;
  assign issue_words = offsets ? phase_words + 2'(group_last && phase_tail) : 2'(window_last);
  assign reserve = to_store ? issue_words : 2'd0;

  assign credit_ok = (store_reserved_q + StoreCountW'(reserve)) <= StoreCountW'(StoreDepth);
  assign issue = busy_q && (gap_q == '0) && credit_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (cmd_all_clear_i) begin
      gap_q <= '0;
    end else if (issue) begin
      gap_q <= (issue_words > 2'd1) ? GapW'(issue_words - 2'd1) : '0;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // read walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_x_q <= 1'b0;
      window_y_q <= 1'b0;
      out_x_q <= '0;
      out_y_q <= '0;
      group_q <= '0;
      window_base_q <= '0;
      row_base_q <= '0;
    end else if (cmd_all_clear_i) begin
      window_x_q <= 1'b0;
      window_y_q <= 1'b0;
      out_x_q <= '0;
      out_y_q <= '0;
      group_q <= '0;
      window_base_q <= '0;
      row_base_q <= '0;
    end else if (issue) begin
      if (!window_x_last) begin
        window_x_q <= 1'b1;
      end else if (!window_y_last) begin
        window_x_q <= 1'b0;
        window_y_q <= 1'b1;
      end else begin
        window_x_q <= 1'b0;
        window_y_q <= 1'b0;
        if (pixel_major && !group_last) begin
          group_q <= group_q + 1'b1;
        end else begin
          if (pixel_major) begin
            group_q <= '0;
          end
          if (!out_x_last) begin
            out_x_q <= out_x_q + 1'b1;
            window_base_q <= window_base_q + (pool_x ? BaseW'(2) : BaseW'(1));
          end else if (!out_y_last) begin
            out_x_q <= '0;
            out_y_q <= out_y_q + 1'b1;
            window_base_q <= row_base_q + row_step;
            row_base_q <= row_base_q + row_step;
          end else begin
            out_x_q <= '0;
            out_y_q <= '0;
            window_base_q <= '0;
            row_base_q <= '0;
            if (!pixel_major) begin
              group_q <= group_last ? '0 : group_q + 1'b1;
            end
          end
        end
      end
    end
  end

  assign pixel_d0 = PixelW'(window_base_q + (window_y_q ? BaseW'(post_q.tile_w) : '0)
      + BaseW'(window_x_q));

  assign vpu_acc_rd_valid_o = issue;
  assign vpu_acc_rd_buffer_o = post_q.c_buffer ^ second_buffer;
  assign vpu_acc_rd_pixel_o = pixel_d0;

  always_comb begin
    meta_d0.group = group_q[0] ^ post_q.group_high;
    meta_d0.p_buffer = post_q.p_buffer ^ second_buffer;
    meta_d0.p_release = buffer_release;
    meta_d0.window_first = !window_x_q && !window_y_q;
    meta_d0.window_last = window_last;
    meta_d0.relu = post_q.relu;
    meta_d0.zero_point = post_q.out_zero_point;
    meta_d0.clip_min = post_q.clip_min;
    meta_d0.clip_max = post_q.clip_max;
    meta_d0.pack.offsets = offsets;
    meta_d0.pack.to_store = to_store;
    meta_d0.pack.pixel_first = !offsets || (group_q == '0);
    meta_d0.pack.group_last = group_last;
    meta_d0.pack.post_last = final_read;
    meta_d0.pack.o_last = post_q.o_last;
    meta_d0.pack.phase = phase_d0;
    meta_d0.pack.pixel = pixel_d0;
  end

  // parameter buffers, two channels to a word
  assign param_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstPar);

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < ParWords; w++) begin
        if (param_write && (dma_spad_wr_i.bank[0] == 1'(b))
            && (dma_spad_wr_i.addr[ParAddrW-1:0] == ParAddrW'(w))) begin
          param_q[b][2*w+:2] <= dma_spad_wr_i.data[ActWordW-1:0];
        end
      end
    end
  end

  // pipeline valids and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (cmd_all_clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[6:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      meta_q[1] <= meta_d0;
    end
    for (int s = 2; s <= 7; s++) begin
      if (valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // bias, as a carry-select add of two halves
  always_ff @(posedge clk_i) begin
    logic [AccW-1:0] acc;
    logic [AccW-1:0] bias;
    logic [BiasLowW:0] low;
    logic [AccW-BiasLowW-1:0] high;
    logic [AccW-BiasLowW-1:0] high_carry;
    if (valid_q[1]) begin
      for (int l = 0; l < Lanes; l++) begin
        acc = acc_vpu_rd_data_i[Lanes*meta_q[1].group+l];
        bias = param_q[meta_q[1].p_buffer][Lanes*meta_q[1].group+l].bias;
        low = {1'b0, acc[BiasLowW-1:0]} + {1'b0, bias[BiasLowW-1:0]};
        high = acc[AccW-1:BiasLowW] + bias[AccW-1:BiasLowW];
        high_carry = (AccW - BiasLowW)'(({acc[AccW-1:BiasLowW], 1'b1}
            + {bias[AccW-1:BiasLowW], 1'b1}) >> 1);
        biased_q2[l] <= {low[BiasLowW] ? high_carry : high, low[BiasLowW-1:0]};
      end
    end
  end

  // 32 x 16 multiply, left in carry-save form
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int l = 0; l < Lanes; l++) begin
        product_q3[l] <= kb_vpu_multiply(biased_q2[l],
                                         param_q[meta_q[2].p_buffer][Lanes*meta_q[2].group+l].mult);
      end
    end
  end

  // Carry-propagate add, carry-select halves. The shift amount less one is taken from the
  // parameters here, a stage ahead of the shifter, to keep the select off the shift path.
  always_ff @(posedge clk_i) begin
    logic [ShiftW-1:0] amount;
    logic [ProductW-1:0] sum;
    logic [ProductW-1:0] carry;
    logic [ProductLowW:0] low;
    logic [ProductW-ProductLowW-1:0] high;
    logic [ProductW-ProductLowW-1:0] high_carry;
    if (valid_q[3]) begin
      for (int l = 0; l < Lanes; l++) begin
        sum = product_q3[l].sum;
        carry = product_q3[l].carry;
        low = {1'b0, sum[ProductLowW-1:0]} + {1'b0, carry[ProductLowW-1:0]};
        high = sum[ProductW-1:ProductLowW] + carry[ProductW-1:ProductLowW];
        high_carry = (ProductW - ProductLowW)'(({sum[ProductW-1:ProductLowW], 1'b1}
            + {carry[ProductW-1:ProductLowW], 1'b1}) >> 1);
        product_q4[l] <= {low[ProductLowW] ? high_carry : high, low[ProductLowW-1:0]};
        amount = param_q[meta_q[3].p_buffer][Lanes*meta_q[3].group+l].shift[ShiftW-1:0];
        shift_zero_q4[l] <= (amount == '0);
        shift_q4[l] <= (amount == '0) ? amount : amount - 1'b1;
      end
    end
  end

  // Rounding shift as (floor(p / 2^(s-1)) + 1) / 2, which equals the rounded quotient. The
  // value saturates when its bits above the saturation width are not all equal.
  always_ff @(posedge clk_i) begin
    logic signed [ProductW-1:0] shifted_value;
    logic [ProductW-SatW:0] upper;
    logic signed [SatW-1:0] saturated;
    if (valid_q[4]) begin
      for (int l = 0; l < Lanes; l++) begin
        shifted_value = product_q4[l] >>> shift_q4[l];
        upper = shifted_value[ProductW-1:SatW-1];
        if ((&upper) || !(|upper)) begin
          saturated = shifted_value[SatW-1:0];
        end else begin
          saturated = upper[ProductW-SatW] ? SatMin : SatMax;
        end
        shift_zero_q5[l] <= shift_zero_q4[l];
        shifted_q5[l] <= saturated;
      end
    end
  end

  // clamp bounds of the instruction, and the same bounds less the zero point
  always_ff @(posedge clk_i) begin
    logic signed [ClipW-1:0] zero_point;
    logic signed [ClipW-1:0] low;
    logic signed [ClipW-1:0] high;
    if (valid_q[4]) begin
      zero_point = ClipW'(signed'(meta_q[4].zero_point));
      low = ClipW'(signed'(meta_q[4].clip_min));
      high = ClipW'(signed'(meta_q[4].clip_max));
      if (meta_q[4].relu && (zero_point > low)) begin
        low = zero_point;
      end
      if (meta_q[4].pack.offsets) begin
        zero_point = '0;
        low = OffsetMin;
        high = OffsetMax;
      end
      clamp_q5.zero_point <= zero_point;
      clamp_q5.low <= low;
      clamp_q5.high <= high;
      clamp_q5.low_shifted <= low - zero_point;
      clamp_q5.high_shifted <= high - zero_point;
      clamp_q5.empty <= (low > high);
    end
  end

  // Round, then zero point, ReLU and clip, or the offsets' 16-bit clamp. The bounds are
  // compared with the value before the zero point is added, so the add and the compares run
  // side by side.
  always_ff @(posedge clk_i) begin
    logic signed [ClipW-1:0] rounded;
    if (valid_q[5]) begin
      for (int l = 0; l < Lanes; l++) begin
        rounded = shift_zero_q5[l] ? ClipW'(shifted_q5[l])
            : (ClipW'(shifted_q5[l]) + ClipW'(1)) >>> 1;
        if (rounded < clamp_q5.low_shifted) begin
          result_q6[l] <= LaneW'(clamp_q5.empty ? clamp_q5.high : clamp_q5.low);
        end else if (rounded > clamp_q5.high_shifted) begin
          result_q6[l] <= LaneW'(clamp_q5.high);
        end else begin
          result_q6[l] <= LaneW'(rounded + clamp_q5.zero_point);
        end
      end
    end
  end

  // pooling, max over the window in arrival order
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (meta_q[6].window_first
          || (signed'(result_q6[l][ByteW-1:0]) > signed'(lane_q7[l][ByteW-1:0]))) begin
        pooled_d6[ByteW*l+:ByteW] = result_q6[l][ByteW-1:0];
      end else begin
        pooled_d6[ByteW*l+:ByteW] = lane_q7[l][ByteW-1:0];
      end
    end
  end

  // masks through the sigmoid
  for (genvar l = 0; l < Lanes; l++) begin : g_sigmoid
    kb_sigmoid u_sigmoid (
        .value_i(result_q6[l]),
        .mask_o (mask_d6[l])
    );
  end

  assign mask_lanes_d6 = kb_vpu_phase(meta_q[6].pack.phase).mask;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      for (int l = 0; l < Lanes; l++) begin
        if (!meta_q[6].pack.offsets) begin
          lane_q7[l] <= LaneW'(pooled_d6[ByteW*l+:ByteW]);
        end else if (mask_lanes_d6[l]) begin
          lane_q7[l] <= LaneW'(mask_d6[l]);
        end else begin
          lane_q7[l] <= result_q6[l];
        end
      end
    end
  end

  // words to the store stream or records to the offset buffer
  assign pack_valid = valid_q[7] && (meta_q[7].pack.offsets || meta_q[7].window_last);

  kb_vpu_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_all_clear_i  (cmd_all_clear_i),
      .vpu_pack_valid_i (pack_valid),
      .vpu_pack_i       (meta_q[7].pack),
      .vpu_pack_lane_i  (lane_q7),
      .pack_out_valid_o (pack_out_valid),
      .pack_out_store_o (pack_out_store),
      .pack_out_last_o  (pack_out_last),
      .pack_out_o_last_o(pack_out_o_last),
      .pack_out_addr_o  (pack_out_addr),
      .pack_out_strobe_o(pack_out_strobe),
      .pack_out_data_o  (pack_out_data)
  );

  assign vpu_agen_ofs_wr_valid_o = pack_out_valid && !pack_out_store;
  assign vpu_agen_ofs_wr_o.addr = pack_out_addr;
  assign vpu_agen_ofs_wr_o.data = pack_out_data;
  assign vpu_agen_ofs_wr_o.strobe = pack_out_strobe;

  // store queue
  assign store_push = pack_out_valid && pack_out_store;
  assign store_word.data = pack_out_data;
  assign store_word.last = pack_out_last;

  kb_fifo #(
      .T    (kb_store_word_t),
      .Depth(StoreDepth)
  ) u_store_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (store_push),
      .in_ready_o (store_ready),
      .in_data_i  (store_word),
      .out_valid_o(vpu_dma_store_valid_o),
      .out_ready_i(vpu_dma_store_ready_i),
      .out_data_o (vpu_dma_store_o),
      .count_o    (store_count)
  );

  assign store_pop = vpu_dma_store_valid_o && vpu_dma_store_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_reserved_q <= '0;
    end else if (cmd_all_clear_i) begin
      store_reserved_q <= '0;
    end else if ((issue && (reserve != '0)) || store_pop) begin
      store_reserved_q <= store_reserved_q + StoreCountW'(issue ? reserve : 2'd0)
          - StoreCountW'(store_pop);
    end
  end

  // buffer release events, one per buffer, the second buffer of a pair released last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_free_q  <= 1'b0;
      p_free_q  <= 1'b0;
      o_ready_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      c_free_q  <= 1'b0;
      p_free_q  <= 1'b0;
      o_ready_q <= 1'b0;
    end else begin
      c_free_q  <= issue && buffer_release;
      p_free_q  <= valid_q[4] && meta_q[4].p_release;
      o_ready_q <= pack_out_valid && !pack_out_store && pack_out_last && pack_out_o_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_free_buffer_q <= 1'b0;
    end else if (issue && buffer_release) begin
      c_free_buffer_q <= vpu_acc_rd_buffer_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_free_buffer_q <= 1'b0;
    end else if (valid_q[4] && meta_q[4].p_release) begin
      p_free_buffer_q <= meta_q[4].p_buffer;
    end
  end

  assign vpu_cmd_c_free_o = c_free_q;
  assign vpu_cmd_c_free_buffer_o = c_free_buffer_q;
  assign vpu_cmd_p_free_o = p_free_q;
  assign vpu_cmd_p_free_buffer_o = p_free_buffer_q;
  assign vpu_cmd_o_ready_o = o_ready_q;

endmodule
