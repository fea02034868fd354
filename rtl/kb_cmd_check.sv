module kb_cmd_check
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  kb_desc_t                  desc_i,
    input  logic      [ AxiDataW-1:0] table_beat_i,
    output logic      [RuleCount-1:0] check_rules_o,
    output kb_level_t                 check_level_o,
    output logic                      check_lower_bad_o,
    output logic                      check_upper_bad_o,
    output logic                      check_window_bad_o,
    output logic                      check_empty_o
);

  localparam int unsigned TilePixelsMax = 128;
  localparam int unsigned OffsetChannels = 27;
  localparam int unsigned LineShift = 4;
  // the rules do not read the output tensor's address and strides
  // verilator lint_off UNUSEDSIGNAL

  kb_desc_t                       desc;
  // verilator lint_on UNUSEDSIGNAL
  kb_op_e                         op;
  logic                           is_conv;
  logic                           is_dw;
  logic                           is_deform;
  logic                           is_matmul;
  logic                           is_attn;
  logic                           is_roi;
  logic           [     DimW-1:0] in_w;
  logic           [     DimW-1:0] in_h;
  logic           [     DimW-1:0] in_c;
  logic           [     DimW-1:0] out_w;
  logic           [     DimW-1:0] out_h;
  logic           [     DimW-1:0] out_c;
  logic           [          2:0] kernel_h;
  logic           [          2:0] kernel_w;
  logic           [          1:0] stride_h;
  logic           [          1:0] stride_w;
  logic           [          2:0] dil_h;
  logic           [          2:0] dil_w;
  logic           [          1:0] groups_log2;
  logic                           pool_x;
  logic                           pool_y;
  logic           [         15:0] tile_pixels;
  logic           [         17:0] tile_samples;
  logic           [RuleCount-1:0] rules;
  logic                           reserved_set;
  logic                           codebook_used;
  logic                           codebook_base_reserved;
  logic                           attn_reserved_set;
  logic                           attn_unused_set;
  kb_desc_roi_t                   roi;
  logic                           roi_reserved_set;
  logic                           roi_unused_set;
  logic           [         19:0] roi_tile_bins;

  // attention shape and one beat of the level table
  logic           [          2:0] attn_levels;
  logic           [          2:0] attn_points;
  logic           [          2:0] attn_head_groups;
  logic           [     DimW-1:0] attn_channels;
  kb_level_desc_t                 entry;
  logic           [       DimW:0] right;
  logic           [       DimW:0] bottom;
  logic                           level_empty;
  logic                           level_window_bad;
  kb_level_t                      level_decoded;

  assign desc = desc_i;
  assign op = desc.ctrl.opcode;
  assign is_conv = (op == OpConv);
  assign is_dw = (op == OpDwConv);
  assign is_deform = (op == OpDeform);
  assign is_matmul = (op == OpMatmul);
  assign is_attn = (op == OpAttn);
  assign is_roi = (op == OpRoi);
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

  // pixels and samples of one full tile
  assign tile_pixels = desc.tile.tile_w * desc.tile.tile_h;
  assign tile_samples = {2'b0, tile_pixels} << groups_log2;

  // attention shape, each head a whole number of channel groups
  assign attn_levels = desc.attn.levels;
  assign attn_points = desc.attn.points;
  assign attn_head_groups = desc.attn.head_size[6:4];
  assign attn_channels = (DimW'(desc.attn.heads) * DimW'(attn_head_groups)) << 4;

  assign attn_reserved_set = (|desc.attn.reserved_hi) || desc.attn.reserved_b15
      || desc.attn.reserved_b7 || desc.attn.reserved_b3;

  // fields of other modes that an attention layer leaves zero
  assign attn_unused_set = desc.ctrl.wgt_int4 || desc.ctrl.mask_en || desc.ctrl.offset_src_mem
      || (desc.ctrl.offset_groups_log2 != '0) || (desc.ctrl.pool != PoolNone)
      || desc.ctrl.out_offsets || (desc.ctrl.pad_value != '0)
      || (desc.geom[29:0] != '0)
      || (desc.in_size.lo != '0) || (desc.in_size.hi != '0)
      || (desc.in_pixel_stride != '0) || (desc.in_row_stride != '0) || (desc.in_group_stride != '0)
      || (desc.wgt_base_lo != '0) || (desc.wgt_base_hi.hi != '0) || (desc.ofs_row_stride != '0)
      || (desc.ofs_par_base_lo != '0) || (desc.ofs_par_base_hi.hi != '0);

  // ROI shape in word 7, and the fields of other modes that an ROI layer leaves zero
  assign roi = kb_desc_roi_t'(desc.attn);
  assign roi_reserved_set = (|roi.reserved_hi) || (|roi.reserved_lo);
  assign roi_tile_bins = 20'(desc.tile.tile_h) * 20'(out_w);

  assign roi_unused_set = desc.ctrl.wgt_int4 || desc.ctrl.mask_en || desc.ctrl.offset_src_mem
      || (desc.ctrl.offset_groups_log2 != '0) || (desc.ctrl.pool != PoolNone)
      || desc.ctrl.out_offsets || (desc.ctrl.pad_value != '0) || (desc.geom[29:0] != '0)
      || (desc.tile.tile_w != '0) || (desc.wgt_base_lo != '0) || (desc.wgt_base_hi.hi != '0)
      || (desc.ofs_row_stride != '0) || (desc.ofs_wgt_base_lo != '0)
      || (desc.ofs_wgt_base_hi.hi != '0) || (desc.ofs_par_base_lo != '0)
      || (desc.ofs_par_base_hi.hi != '0);

  // A level is two beats, words 0 to 3 and then words 4 to 7. The beat is read both ways, and
  // the decoder takes the lower results from the first beat and the upper ones from the second.
  assign entry = kb_level_desc_t'({table_beat_i, table_beat_i});
  assign level_empty = (entry.window_size.lo == '0) || (entry.window_size.hi == '0);
  assign right = {1'b0, entry.window_origin.lo} + {1'b0, entry.window_size.lo};
  assign bottom = {1'b0, entry.window_origin.hi} + {1'b0, entry.window_size.hi};

  assign check_lower_bad_o = (entry.base_lo[3:0] != '0) || (entry.row_stride[3:0] != '0)
      || (entry.group_stride[3:0] != '0) || (|entry.base_hi.reserved);
  assign check_upper_bad_o = (entry.size.lo == '0) || (entry.size.hi == '0)
      || (|entry.size.reserved_hi) || (|entry.size.reserved_lo)
      || (|entry.window_origin.reserved_hi) || (|entry.window_origin.reserved_lo)
      || (|entry.window_size.reserved_hi) || (|entry.window_size.reserved_lo)
      || (|entry.reserved_w7);

  always_comb begin
    if (level_empty) begin
      level_window_bad = (entry.window_size.lo != '0) || (entry.window_size.hi != '0)
          || (entry.window_origin.lo != '0) || (entry.window_origin.hi != '0);
    end else begin
      level_window_bad = (right > {1'b0, entry.size.lo}) || (bottom > {1'b0, entry.size.hi})
          || (entry.window_size.lo > DimW'(AttnWindowMax))
          || (entry.window_size.hi > DimW'(AttnWindowMax));
    end
  end

  always_comb begin
    level_decoded.line_base = {entry.base_hi.hi, entry.base_lo[31:LineShift]};
    level_decoded.line_row_stride = entry.row_stride[31:LineShift];
    level_decoded.line_group_stride = entry.group_stride[31:LineShift];
    level_decoded.width = entry.size.lo;
    level_decoded.height = entry.size.hi;
    level_decoded.window_x = level_empty ? '0 : entry.window_origin.lo;
    level_decoded.window_y = level_empty ? '0 : entry.window_origin.hi;
    level_decoded.window_w = level_empty ? '0 : HalfWidthW'(entry.window_size.lo);
    level_decoded.window_h = level_empty ? '0 : HalfWidthW'(entry.window_size.hi);
    level_decoded.half_width = level_decoded.window_w[HalfWidthW-1:1]
        + HalfWidthW'(level_decoded.window_w[0]);
    level_decoded.spad_base = '0;
  end

  // A plain layer leaves words 30 and 31 reserved, a codebook layer only the upper bits of
  // word 31. Field value 3 takes the codebook rules, so its base is read as a base here.
  assign codebook_used = kb_codebook_indexed(desc.ctrl.codebook);
  assign codebook_base_reserved = (desc.ctrl.codebook == CodebookPlain) ?
      ((|desc.codebook_base_lo) || (|desc.codebook_base_hi)) : (|desc.codebook_base_hi.reserved);

  // validity rules
  assign reserved_set = (|desc.ctrl.reserved) || desc.ctrl.reserved_b24
      || desc.ctrl.reserved_bit || (|desc.geom.reserved)
      || (|desc.in_size.reserved_hi) || (|desc.in_size.reserved_lo)
      || (|desc.channels.reserved_hi) || (|desc.channels.reserved_lo)
      || (|desc.out_size.reserved_hi) || (|desc.out_size.reserved_lo)
      || (|desc.tile.reserved) || (|desc.clip.reserved)
      || (is_attn ? attn_reserved_set : is_roi ? roi_reserved_set : (|desc.attn))
      || (|desc.in_base_hi.reserved) || (|desc.out_base_hi.reserved)
      || (|desc.wgt_base_hi.reserved) || (|desc.par_base_hi.reserved)
      || (|desc.ofs_base_hi.reserved) || (|desc.ofs_wgt_base_hi.reserved)
      || (|desc.ofs_par_base_hi.reserved) || codebook_base_reserved;

  always_comb begin
    rules = '0;
    rules[RuleOpcode] = (op > OpRoi);
    rules[RuleReserved] = reserved_set;
    rules[RuleCodebookField] = (desc.ctrl.codebook == 2'd3);
    rules[RuleCodebookWidth] = codebook_used && desc.ctrl.wgt_int4;
    rules[RuleCodebookMode] = codebook_used && (is_attn || is_roi);
    rules[RuleCodebookAlign] = codebook_used && (desc.codebook_base_lo[3:0] != '0);
    rules[RuleAttnField] = is_attn && attn_unused_set;
    rules[RuleAttnShape] = is_attn && ((attn_levels == '0) || (attn_levels > 3'(AttnLevels))
        || (attn_points == '0) || (attn_points > 3'd4) || (desc.attn.head_size[3:0] != '0)
        || (attn_head_groups == '0) || (attn_head_groups > 3'd4)
        || (desc.attn.heads == '0) || (desc.attn.heads > 5'd16));
    rules[RuleRoiField] = is_roi && roi_unused_set;
    rules[RuleRoiShape] = is_roi && ((roi.samples_log2 == 2'd3) || (roi.rois == '0)
        || (roi.rois > RoiCountW'(RoiMax)) || (out_w > DimW'(RoiOutWMax))
        || (out_h > DimW'(RoiOutHMax)) || (in_c[3:0] != '0) || (in_c > DimW'(ChanPerGroup * RoiGroupsMax))
        || (out_c != in_c));
    rules[RuleKernel] = !is_attn && !is_roi && ((kernel_h == 3'd0) || (kernel_w == 3'd0)
        || (is_dw && !((kernel_h == kernel_w) && ((kernel_h == 3'd3) || (kernel_h == 3'd5))))
        || (is_deform && !((kernel_h == 3'd3) && (kernel_w == 3'd3)))
        || (is_matmul && !((kernel_h == 3'd1) && (kernel_w == 3'd1))));
    rules[RuleStride] = !is_attn && !is_roi && (!(stride_h inside {2'd1, 2'd2})
        || !(stride_w inside {2'd1, 2'd2})
        || (is_matmul && ((stride_h != 2'd1) || (stride_w != 2'd1))));
    rules[RuleDilation] = !is_attn && !is_roi && ((dil_h == 3'd0) || (dil_h > 3'd4) || (dil_w == 3'd0)
        || (dil_w > 3'd4) || (is_matmul && ((dil_h != 3'd1) || (dil_w != 3'd1))));
    rules[RuleSize] = (!is_attn && ((in_w == '0) || (in_h == '0))) || (in_c == '0) || (out_c == '0)
        || (out_w == '0) || (out_h == '0)
        || (is_matmul && ((desc.geom.pad_top != '0) || (desc.geom.pad_left != '0)
        || (out_w != in_w) || (out_h != in_h)));
    rules[RuleAttnChannels] = is_attn && ((in_c != attn_channels) || (out_c != attn_channels));
    rules[RuleChannels] = is_dw && (out_c != in_c);
    rules[RuleWeightWidth] = desc.ctrl.wgt_int4 && is_dw;
    rules[RuleOffsetGroups] = (groups_log2 == 2'd3)
        || (is_deform && ((in_c & ((DimW'(16) << groups_log2) - 1'b1)) != '0))
        || (!is_deform && (desc.ctrl.mask_en || desc.ctrl.offset_src_mem))
        || (!is_deform && !(is_conv && desc.ctrl.out_offsets) && (groups_log2 != 2'd0));
    rules[RuleTileShape] = is_roi ? ((desc.tile.tile_h == '0)
        || (roi_tile_bins > 20'(TilePixelsMax))) : ((desc.tile.tile_w == '0)
        || (desc.tile.tile_h == '0) || (tile_pixels > 16'(TilePixelsMax))
        || (is_deform && (tile_samples > 18'(TilePixelsMax)))
        || (pool_x && desc.tile.tile_w[0]) || (pool_y && desc.tile.tile_h[0])
        || (is_attn && (desc.tile.tile_h != 8'd1)));
    rules[RulePool] = (pool_x && out_w[0]) || (pool_y && out_h[0])
        || ((desc.ctrl.pool != PoolNone) && desc.ctrl.out_offsets);
    rules[RuleClip] = $signed(desc.clip.clip_min) > $signed(desc.clip.clip_max);
    rules[RuleOutputMode] = desc.ctrl.out_offsets
        && (!is_conv || (out_c != (DimW'(OffsetChannels) << groups_log2)));
    rules[RuleAlign] = (desc.wgt_base_lo[4:0] != '0) || (desc.par_base_lo[3:0] != '0)
        || (is_deform && !desc.ctrl.offset_src_mem
        && ((desc.ofs_wgt_base_lo[4:0] != '0) || (desc.ofs_par_base_lo[3:0] != '0)))
        || (is_attn && ((desc.in_base_lo[6:0] != '0) || (desc.ofs_base_lo[2:0] != '0)
        || (desc.ofs_pixel_stride[2:0] != '0) || (desc.ofs_wgt_base_lo[1:0] != '0)))
        || (is_roi && (desc.ofs_base_lo[4:0] != '0));
    rules[RuleDeformLayout] = is_deform && ((desc.in_pixel_stride != 32'd16)
        || (desc.in_base_lo[3:0] != '0) || (desc.in_row_stride[3:0] != '0)
        || (desc.in_group_stride[3:0] != '0));
    rules[RuleDeformPad] = is_deform && (desc.ctrl.pad_value != '0);
    // the level rules are added by the decoder as the table arrives
    rules[RuleAttnLayout] = 1'b0;
    rules[RuleAttnWindow] = 1'b0;
    rules[RuleRoiLayout] = is_roi && ((desc.in_pixel_stride != 32'd16)
        || (desc.in_base_lo[3:0] != '0) || (desc.in_row_stride[3:0] != '0)
        || (desc.in_group_stride[3:0] != '0));
  end

  assign check_rules_o = rules;
  assign check_level_o = level_decoded;
  assign check_window_bad_o = level_window_bad;
  assign check_empty_o = level_empty;

endmodule
