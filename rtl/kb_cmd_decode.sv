module kb_cmd_decode
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      cmd_all_clear_i,
    input  logic      host_cmd_ring_reset_i,
    input  logic      fetch_decode_valid_i,
    input  kb_desc_t  fetch_decode_desc_i,
    output logic      decode_fetch_ready_o,
    output logic      decode_walk_valid_o,
    output kb_layer_t decode_walk_layer_o,
    input  logic      walk_decode_ready_i
);

  localparam int unsigned OperandW = 16;
  localparam int unsigned FactorW = 32;
  localparam int unsigned SpanW = 10;
  localparam int unsigned RuleCount = 16;
  localparam int unsigned ActWordsPerBank = 1024;
  localparam int unsigned PlaneMaxInt8 = 1024;
  localparam int unsigned PlaneMaxInt4 = 512;
  localparam int unsigned TilePixelsMax = 128;
  localparam int unsigned OffsetChannels = 27;
  localparam int unsigned BlockShift = 9;

  typedef enum logic [4:0] {
    StIdle,
    StCheck,
    StPick,
    StPlane,
    StFit,
    StGroups,
    StSlices,
    StBlocksFull,
    StBlocksLast,
    StChunkFull,
    StChunkLast,
    StTapsFull,
    StTapsLast,
    StPadCol,
    StPadRow,
    StTileCol,
    StTileRow,
    StSliceStep,
    StOutCol,
    StOutRow,
    StOgStride,
    StPairChunkFull,
    StPairChunkLast,
    StPairTapsFull,
    StPairTapsLast,
    StOfsCol,
    StOfsRow,
    StDone
  } state_e;

  // rules in the order they are reported
  typedef enum logic [3:0] {
    RuleOpcode,
    RuleReserved,
    RuleKernel,
    RuleStride,
    RuleDilation,
    RuleSize,
    RuleChannels,
    RuleWeightWidth,
    RuleOffsetGroups,
    RuleTileShape,
    RulePool,
    RuleClip,
    RuleOutputMode,
    RuleAlign,
    RuleDeformLayout,
    RuleDeformPad
  } rule_e;

  state_e                      state_q;
  state_e                      state_d;
  kb_layer_t                   layer_q;
  logic                        layer_valid_q;
  logic      [  RuleCount-1:0] rules_q;
  logic      [      SpanW-1:0] half_h_q;
  logic      [      SpanW-1:0] half_w_q;
  logic      [GroupCountW-1:0] groups_q;
  logic      [    2*SpanW-1:0] plane_q;
  logic                        started_q;

  // descriptor fields
  kb_desc_t                    desc;
  kb_op_e                      op;
  logic                        is_conv;
  logic                        is_dw;
  logic                        is_deform;
  logic                        is_matmul;
  logic      [       DimW-1:0] in_w;
  logic      [       DimW-1:0] in_h;
  logic      [       DimW-1:0] in_c;
  logic      [       DimW-1:0] out_w;
  logic      [       DimW-1:0] out_h;
  logic      [       DimW-1:0] out_c;
  logic      [            2:0] kernel_h;
  logic      [            2:0] kernel_w;
  logic      [            1:0] stride_h;
  logic      [            1:0] stride_w;
  logic      [            2:0] dil_h;
  logic      [            2:0] dil_w;
  logic      [            1:0] groups_log2;
  logic                        pool_x;
  logic                        pool_y;
  logic      [           15:0] tile_pixels;
  logic      [           17:0] tile_samples;
  logic      [            5:0] reach_w;
  logic      [            5:0] reach_h;
  logic      [      SpanW-1:0] span_w;
  logic      [      SpanW-1:0] span_h;
  logic      [GroupCountW-1:0] in_groups;
  logic      [         DimW:0] out_groups;
  logic      [         DimW:0] out_og;
  logic      [  RuleCount-1:0] rules;
  logic                        reserved_set;

  // sequential arithmetic
  logic                        arith_start;
  logic                        arith_divide;
  logic      [   OperandW-1:0] arith_a;
  logic      [    FactorW-1:0] arith_b;
  logic                        arith_done;
  logic      [   AxiAddrW-1:0] arith_product;
  logic      [   OperandW-1:0] arith_quotient;
  logic      [   OperandW-1:0] arith_remainder;
  logic                        arith_step;
  logic      [GroupCountW-1:0] groups_fit;
  logic      [GroupCountW-1:0] groups_per_slice;
  logic      [GroupCountW-1:0] dw_slice_groups;
  logic      [GroupCountW-1:0] blocks_full_inputs;
  logic      [GroupCountW-1:0] blocks_last_inputs;
  logic      [BlockCountW-1:0] chunks_full;
  logic      [BlockCountW-1:0] chunks_last;
  logic      [BlockCountW-1:0] pair_chunks_full;
  logic      [BlockCountW-1:0] pair_chunks_last;
  logic      [GroupCountW-1:0] in_blocks;
  logic      [   OperandW-1:0] plane_max;

  assign desc = fetch_decode_desc_i;
  assign op = desc.ctrl.opcode;
  assign is_conv = (op == OpConv);
  assign is_dw = (op == OpDwConv);
  assign is_deform = (op == OpDeform);
  assign is_matmul = (op == OpMatmul);
  assign in_w = desc.in_size.lo;
  assign in_h = desc.in_size.hi;
  assign in_c = desc.channels.lo;
  assign out_c = desc.channels.hi;
  assign out_w = desc.out_size.lo;
  assign out_h = desc.out_size.hi;
  assign kernel_h = desc.geom.kernel_h;
  assign kernel_w = desc.geom.kernel_w;
  assign stride_h = desc.geom.stride_h;
  assign stride_w = desc.geom.stride_w;
  assign dil_h = desc.geom.dil_h;
  assign dil_w = desc.geom.dil_w;
  assign groups_log2 = desc.ctrl.offset_groups_log2;
  assign pool_x = (desc.ctrl.pool == Pool1x2) || (desc.ctrl.pool == Pool2x2);
  assign pool_y = (desc.ctrl.pool == Pool2x1) || (desc.ctrl.pool == Pool2x2);

  // window of one full tile
  assign tile_pixels = desc.tile.tile_w * desc.tile.tile_h;
  assign tile_samples = {2'b0, tile_pixels} << groups_log2;
  // a deformable window is widened by the margin on both sides
  assign reach_w = 6'(kernel_w - 3'd1) * 6'(dil_w) + (is_deform ? {1'b0, desc.geom.margin, 1'b0} : '0);
  assign reach_h = 6'(kernel_h - 3'd1) * 6'(dil_h) + (is_deform ? {1'b0, desc.geom.margin, 1'b0} : '0);

  always_comb begin
    span_w = SpanW'(desc.tile.tile_w - 8'd1) << (stride_w == 2'd2);
    span_h = SpanW'(desc.tile.tile_h - 8'd1) << (stride_h == 2'd2);
    span_w = span_w + SpanW'(reach_w) + 1'b1;
    span_h = span_h + SpanW'(reach_h) + 1'b1;
  end

  assign in_groups = GroupCountW'(({1'b0, in_c} + 13'd15) >> 4);
  assign out_groups = ({1'b0, out_c} + 13'd15) >> 4;
  assign out_og = ({1'b0, out_c} + 13'd31) >> 5;

  // validity rules
  assign reserved_set = (|desc.ctrl.reserved) || desc.ctrl.reserved_bit || (|desc.geom.reserved)
      || (|desc.in_size.reserved_hi) || (|desc.in_size.reserved_lo)
      || (|desc.channels.reserved_hi) || (|desc.channels.reserved_lo)
      || (|desc.out_size.reserved_hi) || (|desc.out_size.reserved_lo)
      || (|desc.tile.reserved) || (|desc.clip.reserved) || (|desc.attn)
      || (|desc.in_base_hi.reserved) || (|desc.out_base_hi.reserved)
      || (|desc.wgt_base_hi.reserved) || (|desc.par_base_hi.reserved)
      || (|desc.ofs_base_hi.reserved) || (|desc.ofs_wgt_base_hi.reserved)
      || (|desc.ofs_par_base_hi.reserved) || (|desc.reserved_w30) || (|desc.reserved_w31);

  always_comb begin
    rules = '0;
    rules[RuleOpcode] = (op[3:2] != 2'b00);
    rules[RuleReserved] = reserved_set;
    rules[RuleKernel] = (kernel_h == 3'd0) || (kernel_w == 3'd0)
        || (is_dw && !((kernel_h == kernel_w) && ((kernel_h == 3'd3) || (kernel_h == 3'd5))))
        || (is_deform && !((kernel_h == 3'd3) && (kernel_w == 3'd3)))
        || (is_matmul && !((kernel_h == 3'd1) && (kernel_w == 3'd1)));
    rules[RuleStride] = !(stride_h inside {2'd1, 2'd2}) || !(stride_w inside {2'd1, 2'd2})
        || (is_matmul && ((stride_h != 2'd1) || (stride_w != 2'd1)));
    rules[RuleDilation] = (dil_h == 3'd0) || (dil_h > 3'd4) || (dil_w == 3'd0) || (dil_w > 3'd4)
        || (is_matmul && ((dil_h != 3'd1) || (dil_w != 3'd1)));
    rules[RuleSize] = (in_w == '0) || (in_h == '0) || (in_c == '0) || (out_c == '0)
        || (out_w == '0) || (out_h == '0)
        || (is_matmul && ((desc.geom.pad_top != '0) || (desc.geom.pad_left != '0)
        || (out_w != in_w) || (out_h != in_h)));
    rules[RuleChannels] = is_dw && (out_c != in_c);
    rules[RuleWeightWidth] = desc.ctrl.wgt_int4 && is_dw;
    rules[RuleOffsetGroups] = (groups_log2 == 2'd3)
        || (is_deform && ((in_c & ((DimW'(16) << groups_log2) - 1'b1)) != '0))
        || (!is_deform && (desc.ctrl.mask_en || desc.ctrl.offset_src_mem))
        || (!is_deform && !(is_conv && desc.ctrl.out_offsets) && (groups_log2 != 2'd0));
    rules[RuleTileShape] = (desc.tile.tile_w == '0) || (desc.tile.tile_h == '0)
        || (tile_pixels > 16'(TilePixelsMax))
        || (is_deform && (tile_samples > 18'(TilePixelsMax)))
        || (pool_x && desc.tile.tile_w[0]) || (pool_y && desc.tile.tile_h[0]);
    rules[RulePool] = (pool_x && out_w[0]) || (pool_y && out_h[0])
        || ((desc.ctrl.pool != PoolNone) && desc.ctrl.out_offsets);
    rules[RuleClip] = $signed(desc.clip.clip_min) > $signed(desc.clip.clip_max);
    rules[RuleOutputMode] = desc.ctrl.out_offsets
        && (!is_conv || (out_c != (DimW'(OffsetChannels) << groups_log2)));
    rules[RuleAlign] = (desc.wgt_base_lo[4:0] != '0) || (desc.par_base_lo[3:0] != '0)
        || (is_deform && !desc.ctrl.offset_src_mem
        && ((desc.ofs_wgt_base_lo[4:0] != '0) || (desc.ofs_par_base_lo[3:0] != '0)));
    rules[RuleDeformLayout] = is_deform && ((desc.in_pixel_stride != 32'd16)
        || (desc.in_base_lo[3:0] != '0) || (desc.in_row_stride[3:0] != '0)
        || (desc.in_group_stride[3:0] != '0));
    rules[RuleDeformPad] = is_deform && (desc.ctrl.pad_value != '0);
  end

  function automatic kb_err_e rule_code(input logic [RuleCount-1:0] failed);
    kb_err_e code;
    code = ErrNone;
    for (int r = RuleCount - 1; r >= 0; r--) begin
      if (failed[r]) begin
        unique case (rule_e'(r))
          RuleOpcode:       code = ErrOpcode;
          RuleReserved:     code = ErrReserved;
          RuleKernel:       code = ErrKernel;
          RuleStride:       code = ErrStride;
          RuleDilation:     code = ErrDilation;
          RuleSize:         code = ErrSize;
          RuleChannels:     code = ErrChannels;
          RuleWeightWidth:  code = ErrWeightWidth;
          RuleOffsetGroups: code = ErrOffsetGroups;
          RuleTileShape:    code = ErrTileShape;
          RulePool:         code = ErrPool;
          RuleClip:         code = ErrClip;
          RuleOutputMode:   code = ErrOutputMode;
          RuleAlign:        code = ErrAlign;
          RuleDeformLayout: code = ErrDeformLayout;
          default:          code = ErrDeformPad;
        endcase
      end
    end
    return code;
  endfunction

  // decode sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (fetch_decode_valid_i && !layer_valid_q) begin
          state_d = StCheck;
        end
      end
      StCheck: state_d = StPick;
      StPick:  state_d = (rules_q != '0) ? StDone : StPlane;
      StFit:   state_d = (plane_q > (2 * SpanW)'(plane_max)) ? StDone : StGroups;
      StDone:  state_d = StIdle;
      StOutRow: begin
        if (arith_done) begin
          state_d = layer_q.deform ? StOgStride : StDone;
        end
      end
      default: begin
        if (arith_done) begin
          state_d = state_e'(state_q + 1'b1);
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (cmd_all_clear_i || host_cmd_ring_reset_i) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // every arithmetic step launches once
  assign arith_step  = !(state_q inside {StIdle, StCheck, StPick, StFit, StDone});
  assign arith_start = arith_step && !started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (cmd_all_clear_i || host_cmd_ring_reset_i || (state_d != state_q)) begin
      started_q <= 1'b0;
    end else if (arith_start) begin
      started_q <= 1'b1;
    end
  end

  assign plane_max = layer_q.int4 ? OperandW'(PlaneMaxInt4) : OperandW'(PlaneMaxInt8);
  assign blocks_full_inputs = layer_q.int4 ? (layer_q.slice_groups + 1'b1) >> 1
      : layer_q.slice_groups;
  assign blocks_last_inputs = layer_q.int4 ? (layer_q.last_slice_groups + 1'b1) >> 1
      : layer_q.last_slice_groups;
  assign chunks_full = (layer_q.full_plan.blocks + BlockCountW'(ChunkBlocksMax - 1)) >> 5;
  assign chunks_last = (layer_q.last_plan.blocks + BlockCountW'(ChunkBlocksMax - 1)) >> 5;
  assign pair_chunks_full = (layer_q.full_plan.blocks + BlockCountW'(PairChunkBlocksMax - 1)) >> 4;
  assign pair_chunks_last = (layer_q.last_plan.blocks + BlockCountW'(PairChunkBlocksMax - 1)) >> 4;
  assign in_blocks = layer_q.int4 ? (groups_q + 1'b1) >> 1 : groups_q;

  always_comb begin
    arith_divide = 1'b0;
    arith_a = '0;
    arith_b = '0;
    unique case (state_q)
      StPlane: begin
        arith_a = OperandW'(half_h_q);
        arith_b = FactorW'(half_w_q);
      end
      StGroups: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(ActWordsPerBank);
        arith_b = FactorW'(plane_q);
      end
      StSlices: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(groups_q);
        arith_b = FactorW'(layer_q.slice_groups);
      end
      StBlocksFull: begin
        arith_a = OperandW'(blocks_full_inputs);
        arith_b = FactorW'(layer_q.taps);
      end
      StBlocksLast: begin
        arith_a = OperandW'(blocks_last_inputs);
        arith_b = FactorW'(layer_q.taps);
      end
      StChunkFull: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.full_plan.blocks) + OperandW'(chunks_full) - 1'b1;
        arith_b = FactorW'(chunks_full);
      end
      StChunkLast: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.last_plan.blocks) + OperandW'(chunks_last) - 1'b1;
        arith_b = FactorW'(chunks_last);
      end
      StTapsFull: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.full_plan.chunk_blocks);
        arith_b = FactorW'(layer_q.taps);
      end
      StTapsLast: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.last_plan.chunk_blocks);
        arith_b = FactorW'(layer_q.taps);
      end
      StPadCol: begin
        arith_a = OperandW'(layer_q.pad_left) + OperandW'(layer_q.margin);
        arith_b = FactorW'(layer_q.in_pixel_stride);
      end
      StPadRow: begin
        arith_a = OperandW'(layer_q.pad_top) + OperandW'(layer_q.margin);
        arith_b = FactorW'(layer_q.in_row_stride);
      end
      StTileCol: begin
        arith_a = OperandW'(layer_q.tile_w) << (layer_q.stride_w == 2'd2);
        arith_b = FactorW'(layer_q.in_pixel_stride);
      end
      StTileRow: begin
        arith_a = OperandW'(layer_q.tile_h) << (layer_q.stride_h == 2'd2);
        arith_b = FactorW'(layer_q.in_row_stride);
      end
      StSliceStep: begin
        arith_a = OperandW'(layer_q.slice_groups);
        arith_b = FactorW'(layer_q.in_group_stride);
      end
      StOutCol: begin
        arith_a = OperandW'(layer_q.tile_w) >> layer_q.pool_x;
        arith_b = FactorW'(layer_q.out_pixel_stride);
      end
      StOutRow: begin
        arith_a = OperandW'(layer_q.tile_h) >> layer_q.pool_y;
        arith_b = FactorW'(layer_q.out_row_stride);
      end
      StOgStride: begin
        arith_a = OperandW'(in_blocks);
        arith_b = FactorW'(layer_q.taps);
      end
      StPairChunkFull: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.full_plan.blocks) + OperandW'(pair_chunks_full) - 1'b1;
        arith_b = FactorW'(pair_chunks_full);
      end
      StPairChunkLast: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.last_plan.blocks) + OperandW'(pair_chunks_last) - 1'b1;
        arith_b = FactorW'(pair_chunks_last);
      end
      StPairTapsFull: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.pair_full_plan.chunk_blocks);
        arith_b = FactorW'(layer_q.taps);
      end
      StPairTapsLast: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.pair_last_plan.chunk_blocks);
        arith_b = FactorW'(layer_q.taps);
      end
      StOfsCol: begin
        arith_a = OperandW'(layer_q.tile_w);
        arith_b = FactorW'(layer_q.ofs_pixel_stride);
      end
      StOfsRow: begin
        arith_a = OperandW'(layer_q.tile_h);
        arith_b = FactorW'(layer_q.ofs_row_stride);
      end
      default: ;
    endcase
  end

  kb_cmd_arith #(
      .OperandW(OperandW),
      .FactorW (FactorW),
      .ProductW(AxiAddrW)
  ) u_arith (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_all_clear_i(cmd_all_clear_i),
      .start_i        (arith_start),
      .divide_i       (arith_divide),
      .a_i            (arith_a),
      .b_i            (arith_b),
      .done_o         (arith_done),
      .product_o      (arith_product),
      .quotient_o     (arith_quotient),
      .remainder_o    (arith_remainder)
  );

  // largest slice that fits one activation buffer, even with INT4 weights
  always_comb begin
    groups_fit = GroupCountW'(arith_quotient);
    if (layer_q.int4) begin
      groups_fit[0] = 1'b0;
    end
    groups_per_slice = (arith_quotient > OperandW'(groups_q)) ? groups_q : groups_fit;
  end

  // A depthwise slice holds the groups of one output-channel group, or one of them when
  // the window is too large for two.
  always_comb begin
    dw_slice_groups = (groups_per_slice > GroupCountW'(2)) ? GroupCountW'(2) : groups_per_slice;
  end

  // descriptor fields and window
  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      rules_q <= rules;
      half_w_q <= (span_w + 1'b1) >> 1;
      half_h_q <= (span_h + 1'b1) >> 1;
      groups_q <= in_groups;
      layer_q.irq_en <= desc.ctrl.irq_en;
      layer_q.fence <= desc.ctrl.fence;
      layer_q.op <= op;
      layer_q.deform <= is_deform;
      layer_q.ofs_mem <= is_deform && desc.ctrl.offset_src_mem;
      layer_q.out_offsets <= is_conv && desc.ctrl.out_offsets;
      layer_q.mask_en <= desc.ctrl.mask_en;
      layer_q.groups_log2 <= groups_log2;
      layer_q.margin <= is_deform ? desc.geom.margin : '0;
      layer_q.ofs_group_size <= GroupW'(in_groups >> groups_log2);
      layer_q.int4 <= desc.ctrl.wgt_int4;
      layer_q.kernel_h <= kernel_h;
      layer_q.kernel_w <= kernel_w;
      layer_q.stride_h <= stride_h;
      layer_q.stride_w <= stride_w;
      layer_q.dil_h <= dil_h;
      layer_q.dil_w <= dil_w;
      layer_q.pad_top <= desc.geom.pad_top;
      layer_q.pad_left <= desc.geom.pad_left;
      layer_q.pad_value <= desc.ctrl.pad_value;
      layer_q.in_w <= in_w;
      layer_q.in_h <= in_h;
      layer_q.out_w <= out_w;
      layer_q.out_h <= out_h;
      layer_q.tile_w <= desc.tile.tile_w;
      layer_q.tile_h <= desc.tile.tile_h;
      layer_q.taps <= TapW'(kernel_h) * TapW'(kernel_w);
      layer_q.reach_w <= reach_w;
      layer_q.reach_h <= reach_h;
      layer_q.half_width <= HalfWidthW'((span_w + 1'b1) >> 1);
      layer_q.window_group_first <= (desc.in_group_stride == 32'd16)
          && (desc.in_pixel_stride != 32'd16);
      layer_q.pixel_major <= (desc.out_group_stride == 32'd16) && (desc.out_pixel_stride != 32'd16)
          && !desc.ctrl.out_offsets;
      layer_q.in_last_bytes <= (in_c[3:0] == '0) ? 5'd16 : {1'b0, in_c[3:0]};
      layer_q.out_last_bytes <= (out_c[3:0] == '0) ? 5'd16 : {1'b0, out_c[3:0]};
      layer_q.last_og_single <= ({out_og[DimW-1:0], 1'b0} != out_groups);
      layer_q.og_last <= OgW'(out_og - 1'b1);
      layer_q.pool_x <= pool_x;
      layer_q.pool_y <= pool_y;
      layer_q.pool <= desc.ctrl.pool;
      layer_q.relu <= desc.ctrl.relu;
      layer_q.out_zero_point <= desc.tile.out_zero_point;
      layer_q.clip_min <= desc.clip.clip_min;
      layer_q.clip_max <= desc.clip.clip_max;
      layer_q.in_base <= kb_desc_addr(desc.in_base_lo, desc.in_base_hi.hi);
      layer_q.in_pixel_stride <= desc.in_pixel_stride;
      layer_q.in_row_stride <= desc.in_row_stride;
      layer_q.in_group_stride <= desc.in_group_stride;
      layer_q.out_group_stride <= desc.out_group_stride;
      layer_q.wgt_base <= kb_desc_addr(desc.wgt_base_lo, desc.wgt_base_hi.hi);
      layer_q.par_base <= kb_desc_addr(desc.par_base_lo, desc.par_base_hi.hi);
      layer_q.ofs_base <= kb_desc_addr(desc.ofs_base_lo, desc.ofs_base_hi.hi);
      layer_q.ofs_pixel_stride <= desc.ofs_pixel_stride;
      layer_q.ofs_row_stride <= desc.ofs_row_stride;
      layer_q.ofs_wgt_base <= kb_desc_addr(desc.ofs_wgt_base_lo, desc.ofs_wgt_base_hi.hi);
      layer_q.ofs_par_base <= kb_desc_addr(desc.ofs_par_base_lo, desc.ofs_par_base_hi.hi);
      layer_q.attn <= 1'b0;
      layer_q.levels_last <= '0;
      layer_q.points_last <= '0;
      layer_q.level_points <= '0;
      layer_q.head_groups_last <= '0;
      layer_q.queries <= '0;
      layer_q.ref_word <= '0;
      layer_q.rec_tile_step <= '0;
      layer_q.level_live <= '0;
      layer_q.levels <= '0;
      layer_q.level_window_base <= '0;
      // offset records are the output tensor of an out_offsets convolution
      if (desc.ctrl.out_offsets) begin
        layer_q.out_base <= kb_desc_addr(desc.ofs_base_lo, desc.ofs_base_hi.hi);
        layer_q.out_pixel_stride <= desc.ofs_pixel_stride;
        layer_q.out_row_stride <= desc.ofs_row_stride;
      end else begin
        layer_q.out_base <= kb_desc_addr(desc.out_base_lo, desc.out_base_hi.hi);
        layer_q.out_pixel_stride <= desc.out_pixel_stride;
        layer_q.out_row_stride <= desc.out_row_stride;
      end
    end
  end

  // first failing rule, then the tile fit
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StPick:  layer_q.error <= rule_code(rules_q);
      StFit: begin
        if (plane_q > (2 * SpanW)'(plane_max)) begin
          layer_q.error <= ErrTileFit;
        end
      end
      default: ;
    endcase
  end

  // arithmetic results
  always_ff @(posedge clk_i) begin
    if (arith_done) begin
      unique case (state_q)
        StPlane: begin
          plane_q       <= (2 * SpanW)'(arith_product);
          layer_q.plane <= PlaneW'(arith_product);
        end
        StGroups: begin
          layer_q.slice_groups <= (layer_q.op == OpDwConv) ? dw_slice_groups : groups_per_slice;
        end
        StSlices: begin
          if (layer_q.op == OpDwConv) begin
            layer_q.slice_last        <= '0;
            layer_q.last_slice_groups <= GroupCountW'(1);
          end else if (arith_remainder == '0) begin
            layer_q.slice_last        <= GroupCountW'(arith_quotient - 1'b1);
            layer_q.last_slice_groups <= layer_q.slice_groups;
          end else begin
            layer_q.slice_last        <= GroupCountW'(arith_quotient);
            layer_q.last_slice_groups <= GroupCountW'(arith_remainder);
          end
        end
        StBlocksFull:    layer_q.full_plan.blocks <= BlockCountW'(arith_product);
        StBlocksLast:    layer_q.last_plan.blocks <= BlockCountW'(arith_product);
        StChunkFull:     layer_q.full_plan.chunk_blocks <= ChunkW'(arith_quotient);
        StChunkLast:     layer_q.last_plan.chunk_blocks <= ChunkW'(arith_quotient);
        StTapsFull: begin
          layer_q.full_plan.chunk_taps   <= TapW'(arith_remainder);
          layer_q.full_plan.chunk_groups <= ChunkGroupW'(arith_quotient) << layer_q.int4;
        end
        StTapsLast: begin
          layer_q.last_plan.chunk_taps   <= TapW'(arith_remainder);
          layer_q.last_plan.chunk_groups <= ChunkGroupW'(arith_quotient) << layer_q.int4;
        end
        StPadCol:        layer_q.pad_col_offset <= arith_product;
        StPadRow:        layer_q.pad_row_offset <= arith_product;
        StTileCol:       layer_q.tile_col_step <= arith_product;
        StTileRow:       layer_q.tile_row_step <= arith_product;
        StSliceStep:     layer_q.slice_step <= arith_product;
        StOutCol:        layer_q.out_col_step <= arith_product;
        StOutRow:        layer_q.out_row_step <= arith_product;
        StOgStride:      layer_q.og_wgt_stride <= arith_product << BlockShift;
        StPairChunkFull: layer_q.pair_full_plan.chunk_blocks <= ChunkW'(arith_quotient);
        StPairChunkLast: layer_q.pair_last_plan.chunk_blocks <= ChunkW'(arith_quotient);
        StPairTapsFull: begin
          layer_q.pair_full_plan.blocks       <= layer_q.full_plan.blocks;
          layer_q.pair_full_plan.chunk_taps   <= TapW'(arith_remainder);
          layer_q.pair_full_plan.chunk_groups <= ChunkGroupW'(arith_quotient) << layer_q.int4;
        end
        StPairTapsLast: begin
          layer_q.pair_last_plan.blocks       <= layer_q.last_plan.blocks;
          layer_q.pair_last_plan.chunk_taps   <= TapW'(arith_remainder);
          layer_q.pair_last_plan.chunk_groups <= ChunkGroupW'(arith_quotient) << layer_q.int4;
        end
        StOfsCol:        layer_q.ofs_col_step <= arith_product;
        StOfsRow:        layer_q.ofs_row_step <= arith_product;
        default:         ;
      endcase
    end
  end

  // one decoded layer waits for the walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_valid_q <= 1'b0;
    end else if (cmd_all_clear_i || host_cmd_ring_reset_i) begin
      layer_valid_q <= 1'b0;
    end else if (state_q == StDone) begin
      layer_valid_q <= 1'b1;
    end else if (walk_decode_ready_i) begin
      layer_valid_q <= 1'b0;
    end
  end

  // the descriptor is copied in the check step, so the next fetch may start at once
  assign decode_fetch_ready_o = (state_q == StCheck);
  assign decode_walk_valid_o  = layer_valid_q;
  assign decode_walk_layer_o  = layer_q;

endmodule
