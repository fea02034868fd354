module kb_cmd_decode
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     cmd_all_clear_i,
    input  logic                     fetch_decode_valid_i,
    input  kb_desc_t                 fetch_decode_desc_i,
    output logic                     decode_fetch_ready_o,
    input  logic                     fetch_decode_table_valid_i,
    input  logic      [AxiDataW-1:0] fetch_decode_table_data_i,
    output logic                     decode_walk_valid_o,
    output kb_layer_t                decode_walk_layer_o,
    input  logic                     walk_decode_ready_i
);

  localparam int unsigned OperandW = 16;
  localparam int unsigned FactorW = 32;
  localparam int unsigned SpanW = 10;
  localparam int unsigned ActWordsPerBank = 1024;
  localparam int unsigned PlaneMaxInt8 = 1024;
  localparam int unsigned PlaneMaxInt4 = 512;
  localparam int unsigned Index2BlockShift = 7;
  localparam int unsigned AreaW = 17;
  localparam int unsigned RecordWordsW = 11;
  localparam int unsigned AttnAreaMax = 1024;
  localparam int unsigned AttnHalfWords = 256;
  localparam int unsigned PointBytesShift = 3;

  typedef enum logic [5:0] {
    StIdle,
    StCheck,
    StTable,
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
    StAttnArea0,
    StAttnArea1,
    StAttnArea2,
    StAttnArea3,
    StAttnPoints,
    StAttnFit,
    StAttnLastDiv,
    StAttnLastPoints,
    StAttnRow,
    StAttnWin0,
    StAttnWin1,
    StAttnWin2,
    StAttnWin3,
    StDone
  } state_e;

  state_e                          state_q;
  state_e                          state_d;
  kb_layer_t                       layer_q;
  logic                            layer_valid_q;
  logic         [   RuleCount-1:0] rules_q;
  logic         [       SpanW-1:0] half_h_q;
  logic         [       SpanW-1:0] half_w_q;
  logic         [ GroupCountW-1:0] groups_q;
  logic         [     2*SpanW-1:0] plane_q;
  logic                            started_q;
  logic         [RecordWordsW-1:0] record_words_q;
  logic                            codebook_wait_q;

  // descriptor fields
  kb_desc_t                        desc;
  kb_op_e                          op;
  logic                            is_conv;
  logic                            is_deform;
  logic                            is_attn;
  logic                            is_roi;
  // word 7 of an ROI layer, whose reserved bits only the rules read
  // verilator lint_off UNUSEDSIGNAL
  kb_desc_roi_t                    roi;
  // verilator lint_on UNUSEDSIGNAL
  logic         [        DimW-1:0] in_w;
  logic         [        DimW-1:0] in_h;
  logic         [        DimW-1:0] in_c;
  logic         [        DimW-1:0] out_w;
  logic         [        DimW-1:0] out_h;
  logic         [        DimW-1:0] out_c;
  logic         [             2:0] kernel_h;
  logic         [             2:0] kernel_w;
  logic         [             1:0] stride_h;
  logic         [             1:0] stride_w;
  logic         [             2:0] dil_h;
  logic         [             2:0] dil_w;
  logic         [             1:0] groups_log2;
  logic                            pool_x;
  logic                            pool_y;
  logic         [             5:0] reach_w;
  logic         [             5:0] reach_h;
  logic         [       SpanW-1:0] span_w;
  logic         [       SpanW-1:0] span_h;
  logic         [ GroupCountW-1:0] in_groups;
  logic         [          DimW:0] out_groups;
  logic         [          DimW:0] out_og;
  logic         [   RuleCount-1:0] rules;
  logic         [   RuleCount-1:0] rules_all;

  // attention shape and level table
  logic         [             2:0] attn_levels;
  logic         [             2:0] attn_points;
  logic         [             2:0] attn_head_groups;
  kb_level_t                       level_decoded;
  logic                            level_lower_bad;
  logic                            level_upper_bad;
  logic                            level_window_bad;
  logic                            level_empty;
  logic                            table_beat;
  logic                            table_last;
  logic                            level_layout_bad;
  logic                            level_rule_window_bad;
  logic                            level_area_done;
  logic                            level_window_done;
  logic         [       AreaW-1:0] area_sum;
  logic         [  AttnLevelW-1:0] arith_level;
  logic         [    OperandW-1:0] attn_product;

  // codebook, read by the fetch unit as one beat on the table port
  logic                            codebook_read;
  logic                            codebook_beat;
  logic         [             1:0] block_scale;

  // sequential arithmetic
  logic                            arith_start;
  logic                            arith_divide;
  logic         [    OperandW-1:0] arith_a;
  logic         [     FactorW-1:0] arith_b;
  logic                            arith_done;
  logic         [    AxiAddrW-1:0] arith_product;
  logic         [    OperandW-1:0] arith_quotient;
  logic         [    OperandW-1:0] arith_remainder;
  logic                            arith_step;
  logic         [ GroupCountW-1:0] groups_fit;
  logic         [ GroupCountW-1:0] groups_per_slice;
  logic         [ GroupCountW-1:0] dw_slice_groups;
  logic         [ GroupCountW-1:0] blocks_full_inputs;
  logic         [ GroupCountW-1:0] blocks_last_inputs;
  logic         [ BlockCountW-1:0] chunks_full;
  logic         [ BlockCountW-1:0] chunks_last;
  logic         [ BlockCountW-1:0] pair_chunks_full;
  logic         [ BlockCountW-1:0] pair_chunks_last;
  logic         [ GroupCountW-1:0] in_blocks;
  logic         [    OperandW-1:0] plane_max;

  assign desc = fetch_decode_desc_i;
  assign op = desc.ctrl.opcode;
  assign is_conv = (op == OpConv);
  assign is_deform = (op == OpDeform);
  assign is_attn = (op == OpAttn);
  assign is_roi = (op == OpRoi);
  assign roi = kb_desc_roi_t'(desc.attn);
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

  assign attn_levels = desc.attn.levels;
  assign attn_points = desc.attn.points;
  assign attn_head_groups = desc.attn.head_size[6:4];

  // validity rules, and the level table one beat at a time
  kb_cmd_check u_check (
      .desc_i            (desc),
      .table_beat_i      (fetch_decode_table_data_i),
      .check_rules_o     (rules),
      .check_level_o     (level_decoded),
      .check_lower_bad_o (level_lower_bad),
      .check_upper_bad_o (level_upper_bad),
      .check_window_bad_o(level_window_bad),
      .check_empty_o     (level_empty)
  );

  assign table_beat = (state_q == StTable) && fetch_decode_table_valid_i;
  assign level_area_done = arith_done
      && (state_q inside {StAttnArea0, StAttnArea1, StAttnArea2, StAttnArea3});
  assign level_window_done = arith_done
      && (state_q inside {StAttnWin0, StAttnWin1, StAttnWin2, StAttnWin3});

  // level table, or the map of an ROI layer
  kb_cmd_decode_level #(
      .AreaW(AreaW)
  ) u_level (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .decode_level_check_i      (state_q == StCheck),
      .decode_level_pick_i       (state_q == StPick),
      .decode_level_desc_i       (desc),
      .decode_level_beat_i       (table_beat),
      .check_level_i             (level_decoded),
      .check_lower_bad_i         (level_lower_bad),
      .check_upper_bad_i         (level_upper_bad),
      .check_window_bad_i        (level_window_bad),
      .check_empty_i             (level_empty),
      .decode_level_area_done_i  (level_area_done),
      .decode_level_window_done_i(level_window_done),
      .decode_level_index_i      (arith_level),
      .decode_level_product_i    (arith_product),
      .level_decode_table_last_o (table_last),
      .level_decode_layout_bad_o (level_layout_bad),
      .level_decode_window_bad_o (level_rule_window_bad),
      .level_decode_area_o       (area_sum),
      .level_decode_live_o       (layer_q.level_live),
      .level_decode_levels_o     (layer_q.levels),
      .level_decode_window_base_o(layer_q.level_window_base)
  );

  // descriptor rules with the level rules of the table
  always_comb begin
    rules_all = rules_q;
    rules_all[RuleAttnLayout] = rules_q[RuleAttnLayout] || level_layout_bad;
    rules_all[RuleAttnWindow] = rules_q[RuleAttnWindow] || level_rule_window_bad;
  end

  // The fetch unit reads a codebook for the same descriptors, whatever their rules give.
  assign codebook_read = kb_codebook_read(op, desc.ctrl.codebook);
  assign codebook_beat = codebook_wait_q && fetch_decode_table_valid_i;

  // The block size scales the weight stride's operand, which keeps the shift after the product
  // constant.
  assign block_scale = 2'(CodebookIndex2) - 2'(layer_q.codebook);

  // window of one full tile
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

  // decode sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (fetch_decode_valid_i && decode_fetch_ready_o) begin
          state_d = StCheck;
        end
      end
      StCheck: state_d = is_attn ? StTable : StPick;
      StTable: begin
        if (table_beat && table_last) begin
          state_d = StPick;
        end
      end
      StPick: begin
        if (rules_all != '0) begin
          state_d = StDone;
        end else begin
          state_d = layer_q.attn ? StAttnArea0 : layer_q.roi ? StOutCol : StPlane;
        end
      end
      StFit:   state_d = (plane_q > (2 * SpanW)'(plane_max)) ? StDone : StGroups;
      StAttnFit: begin
        if ((area_sum > AreaW'(AttnAreaMax)) || (record_words_q > RecordWordsW'(AttnHalfWords)))
        begin
          state_d = StDone;
        end else begin
          state_d = StAttnLastDiv;
        end
      end
      StOfsRow: begin
        if (arith_done) begin
          state_d = StDone;
        end
      end
      StAttnWin3: begin
        if (arith_done) begin
          state_d = StOutCol;
        end
      end
      StDone: begin
        if (!codebook_wait_q) begin
          state_d = StIdle;
        end
      end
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
    end else if (cmd_all_clear_i) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // every arithmetic step launches once
  assign arith_step  = !(state_q inside {StIdle, StCheck, StTable, StPick, StFit, StAttnFit, StDone});
  assign arith_start = arith_step && !started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (cmd_all_clear_i || (state_d != state_q)) begin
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
        arith_b = FactorW'(layer_q.taps) << block_scale;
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
      StAttnArea0, StAttnArea1, StAttnArea2, StAttnArea3: begin
        if (layer_q.level_live[arith_level]) begin
          arith_a = OperandW'(layer_q.levels[arith_level].window_h[HalfWidthW-1:1])
              + OperandW'(layer_q.levels[arith_level].window_h[0]);
        end
        arith_b = FactorW'(layer_q.levels[arith_level].half_width);
      end
      StAttnPoints: begin
        arith_a = OperandW'(layer_q.tile_w);
        arith_b = FactorW'(layer_q.level_points);
      end
      StAttnLastDiv: begin
        arith_divide = 1'b1;
        arith_a = OperandW'(layer_q.out_w);
        arith_b = FactorW'(layer_q.tile_w);
      end
      StAttnLastPoints: begin
        arith_a = OperandW'(layer_q.tile_last_w);
        arith_b = FactorW'(layer_q.level_points);
      end
      StAttnRow: begin
        arith_a = OperandW'(layer_q.out_w);
        arith_b = FactorW'(layer_q.level_points);
      end
      StAttnWin0, StAttnWin1, StAttnWin2, StAttnWin3: begin
        arith_a = OperandW'(layer_q.levels[arith_level].window_y);
        arith_b = FactorW'(layer_q.levels[arith_level].line_row_stride);
      end
      default: ;
    endcase
  end

  always_comb begin
    unique case (state_q)
      StAttnArea1, StAttnWin1: arith_level = AttnLevelW'(1);
      StAttnArea2, StAttnWin2: arith_level = AttnLevelW'(2);
      StAttnArea3, StAttnWin3: arith_level = AttnLevelW'(3);
      default:                 arith_level = '0;
    endcase
  end

  assign attn_product = arith_product[OperandW-1:0];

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
      // an ROI tile is tile_h whole rows of bins
      layer_q.tile_w <= is_roi ? out_w[7:0] : desc.tile.tile_w;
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
      layer_q.attn <= is_attn;
      layer_q.levels_last <= is_attn ? AttnLevelW'(attn_levels - 1'b1) : '0;
      layer_q.points_last <= is_attn ? AttnPointW'(attn_points - 1'b1) : '0;
      layer_q.level_points <= is_attn ? 5'(attn_levels) * 5'(attn_points) : '0;
      layer_q.head_groups_last <= is_attn ? 2'(attn_head_groups - 1'b1) : '0;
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
      StPick:  layer_q.error <= kb_rule_code(rules_all);
      StFit: begin
        if (plane_q > (2 * SpanW)'(plane_max)) begin
          layer_q.error <= ErrTileFit;
        end
      end
      StAttnFit: begin
        if (area_sum > AreaW'(AttnAreaMax)) begin
          layer_q.error <= ErrAttnWindowFit;
        end else if (record_words_q > RecordWordsW'(AttnHalfWords)) begin
          layer_q.error <= ErrAttnRecords;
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
        StOgStride:      layer_q.og_wgt_stride <= arith_product << Index2BlockShift;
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
        StAttnPoints: begin
          layer_q.ref_word      <= OfsHalfAddrW'((attn_product + 1'b1) >> 1);
          layer_q.rec_tile_step <= RecStepW'(attn_product << PointBytesShift);
        end
        StAttnLastDiv: begin
          layer_q.tile_last_w <= (arith_remainder == '0) ? layer_q.tile_w : 8'(arith_remainder);
        end
        StAttnLastPoints: begin
          layer_q.ref_word_last <= OfsHalfAddrW'((attn_product + 1'b1) >> 1);
          layer_q.rec_last_step <= RecStepW'(attn_product << PointBytesShift);
        end
        StAttnRow:       layer_q.rec_row_step <= RecRowStepW'(arith_product << PointBytesShift);
        default:         ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      layer_q.roi <= is_roi;
      layer_q.roi_samples_log2 <= is_roi ? roi.samples_log2 : '0;
      layer_q.rois_last <= is_roi ? RoiIdxW'(roi.rois - 1'b1) : '0;
      layer_q.roi_groups_last <= is_roi ? 4'(in_groups - 1'b1) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      rules_q <= rules;
    end
  end

  // words of a tile's records and reference points
  always_ff @(posedge clk_i) begin
    if (arith_done && (state_q == StAttnPoints)) begin
      record_words_q <= RecordWordsW'((attn_product + 1'b1) >> 1)
          + ((RecordWordsW'(layer_q.tile_w) + RecordWordsW'(3)) >> 2);
    end
  end

  // The layer waits in its last step until its codebook has arrived. The beat lands in the
  // decoded layer, which is the only copy until the walker takes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codebook_wait_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      codebook_wait_q <= 1'b0;
    end else if (state_q == StCheck) begin
      codebook_wait_q <= codebook_read;
    end else if (codebook_beat) begin
      codebook_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      layer_q.codebook <= codebook_read ? desc.ctrl.codebook : CodebookPlain;
    end
  end

  always_ff @(posedge clk_i) begin
    if (codebook_beat) begin
      layer_q.codebook_table <= kb_codebook_t'(fetch_decode_table_data_i);
    end
  end

  // one decoded layer waits for the walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      layer_valid_q <= 1'b0;
    end else if ((state_q == StDone) && !codebook_wait_q) begin
      layer_valid_q <= 1'b1;
    end else if (walk_decode_ready_i) begin
      layer_valid_q <= 1'b0;
    end
  end

  // The descriptor is taken in idle and copied in the check step that follows. The fetch unit
  // keeps it in place for that cycle, because its next read can return no beat sooner.
  assign decode_fetch_ready_o = (state_q == StIdle) && !layer_valid_q;
  assign decode_walk_valid_o  = layer_valid_q;

  assign decode_walk_layer_o  = layer_q;

endmodule
