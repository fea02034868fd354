package kb_cmd_pkg;

  import kb_pkg::*;

  // layer loop bounds
  localparam int unsigned GroupCountW = 9;
  localparam int unsigned BlockCountW = 14;
  localparam int unsigned ChunkW = 6;
  localparam int unsigned ChunkGroupW = 7;
  localparam int unsigned OgW = 8;
  localparam int unsigned DescSlots = 8;
  localparam int unsigned RecStepW = 16;
  localparam int unsigned RecRowStepW = 20;

  // Position of the next unit of a cut layer, saved in its client's context and given back to
  // the walker when the layer resumes. Only the walker reads its fields; zero is the first unit.
  localparam int unsigned ResumeW = 32;
  typedef logic [ResumeW-1:0] kb_resume_t;

  // Attention resumes at a query tile of a channel group. The tile is given by its query row and
  // its index within the row, so the walker can step its running addresses up to it.
  typedef struct packed {
    logic [ResumeW-2*DimW-1:0] group;
    logic [DimW-1:0]           row;
    logic [DimW-1:0]           column;
  } kb_attn_resume_t;

  // ROI alignment resumes at an ROI, with all its channel groups and tiles
  typedef struct packed {
    logic [ResumeW-RoiIdxW-1:0] reserved;
    logic [RoiIdxW-1:0]         roi;
  } kb_roi_resume_t;

  // Resume position of the tile modes: the origin of the next output tile, in output pixels.
  typedef struct packed {
    logic [ResumeW-2*DimW-1:0] reserved;
    logic [DimW-1:0]           oy0;
    logic [DimW-1:0]           ox0;
  } kb_tile_resume_t;

  // scoreboard token states
  typedef enum logic [1:0] {
    BufFree      = 2'd0,
    BufFilling   = 2'd1,
    BufReady     = 2'd2,
    BufReleasing = 2'd3
  } kb_buf_state_e;

  // chunk split of one (output-channel group, slice)
  typedef struct packed {
    logic [BlockCountW-1:0] blocks;
    logic [ChunkW-1:0]      chunk_blocks;
    logic [TapW-1:0]        chunk_taps;
    logic [ChunkGroupW-1:0] chunk_groups;
  } kb_chunk_plan_t;

  // decoded layer, everything the walker needs
  typedef struct packed {
    kb_err_e                             error;
    logic                                irq_en;
    logic                                fence;
    kb_op_e                              op;
    logic                                deform;
    logic                                ofs_mem;
    logic                                out_offsets;
    logic                                mask_en;
    logic [1:0]                          groups_log2;
    logic [3:0]                          margin;
    logic [GroupW-1:0]                   ofs_group_size;
    logic                                int4;
    logic [2:0]                          kernel_h;
    logic [2:0]                          kernel_w;
    logic [TapW-1:0]                     taps;
    logic [1:0]                          stride_h;
    logic [1:0]                          stride_w;
    logic [2:0]                          dil_h;
    logic [2:0]                          dil_w;
    logic [4:0]                          pad_top;
    logic [4:0]                          pad_left;
    logic [7:0]                          pad_value;
    logic [DimW-1:0]                     in_w;
    logic [DimW-1:0]                     in_h;
    logic [DimW-1:0]                     out_w;
    logic [DimW-1:0]                     out_h;
    logic [7:0]                          tile_w;
    logic [7:0]                          tile_h;
    logic [5:0]                          reach_w;
    logic [5:0]                          reach_h;
    logic [HalfWidthW-1:0]               half_width;
    logic [PlaneW-1:0]                   plane;
    logic                                window_group_first;
    logic                                pixel_major;
    logic [4:0]                          in_last_bytes;
    logic [4:0]                          out_last_bytes;
    logic                                last_og_single;
    logic [OgW-1:0]                      og_last;
    logic [GroupCountW-1:0]              slice_last;
    logic [GroupCountW-1:0]              slice_groups;
    logic [GroupCountW-1:0]              last_slice_groups;
    kb_chunk_plan_t                      full_plan;
    kb_chunk_plan_t                      last_plan;
    kb_chunk_plan_t                      pair_full_plan;
    kb_chunk_plan_t                      pair_last_plan;
    logic                                pool_x;
    logic                                pool_y;
    kb_pool_e                            pool;
    logic                                relu;
    logic [7:0]                          out_zero_point;
    logic [7:0]                          clip_min;
    logic [7:0]                          clip_max;
    logic [AxiAddrW-1:0]                 in_base;
    logic [31:0]                         in_pixel_stride;
    logic [31:0]                         in_row_stride;
    logic [31:0]                         in_group_stride;
    logic [AxiAddrW-1:0]                 out_base;
    logic [31:0]                         out_pixel_stride;
    logic [31:0]                         out_row_stride;
    logic [31:0]                         out_group_stride;
    logic [AxiAddrW-1:0]                 wgt_base;
    logic [AxiAddrW-1:0]                 par_base;
    logic [AxiAddrW-1:0]                 pad_col_offset;
    logic [AxiAddrW-1:0]                 pad_row_offset;
    logic [AxiAddrW-1:0]                 tile_col_step;
    logic [AxiAddrW-1:0]                 tile_row_step;
    logic [AxiAddrW-1:0]                 slice_step;
    logic [AxiAddrW-1:0]                 out_col_step;
    logic [AxiAddrW-1:0]                 out_row_step;
    logic [AxiAddrW-1:0]                 og_wgt_stride;
    logic [AxiAddrW-1:0]                 ofs_base;
    logic [31:0]                         ofs_pixel_stride;
    logic [31:0]                         ofs_row_stride;
    logic [AxiAddrW-1:0]                 ofs_wgt_base;
    logic [AxiAddrW-1:0]                 ofs_par_base;
    logic [AxiAddrW-1:0]                 ofs_col_step;
    logic [AxiAddrW-1:0]                 ofs_row_step;
    // Attention sampling reads in_base as the level table, ofs_base and ofs_pixel_stride as
    // the record base and head stride, and ofs_wgt_base as the reference-point base.
    logic                                attn;
    logic [AttnLevelW-1:0]               levels_last;
    logic [AttnPointW-1:0]               points_last;
    logic [4:0]                          level_points;
    logic [1:0]                          head_groups_last;
    logic [OfsHalfAddrW-1:0]             ref_word;
    logic [RecStepW-1:0]                 rec_tile_step;
    logic [7:0]                          tile_last_w;
    logic [OfsHalfAddrW-1:0]             ref_word_last;
    logic [RecStepW-1:0]                 rec_last_step;
    logic [RecRowStepW-1:0]              rec_row_step;
    logic [AttnLevels-1:0]               level_live;
    kb_level_t [AttnLevels-1:0]          levels;
    logic [AttnLevels-1:0][AxiAddrW-1:0] level_window_base;
    // ROI alignment reads in_base and the input strides as the map, ofs_base as the ROI table
    // and ofs_pixel_stride as the output stride between ROIs
    logic                                roi;
    logic [1:0]                          roi_samples_log2;
    logic [RoiIdxW-1:0]                  rois_last;
    logic [3:0]                          roi_groups_last;
    // codebook weights, the table as read from the codebook base
    kb_codebook_e                        codebook;
    kb_codebook_t                        codebook_table;
  } kb_layer_t;

  // checked ROI record, record fetch to walker; only error is defined when error is set
  typedef struct packed {
    kb_roi_affine_t        affine;
    logic [DimW-1:0]       window_x;
    logic [DimW-1:0]       window_y;
    logic [HalfWidthW-1:0] window_w;
    logic [HalfWidthW-1:0] window_h;
    logic [HalfWidthW-1:0] half_width;
    logic [PlaneW-1:0]     plane;
    logic                  empty;
    logic                  groups_fit;
    logic [7:0]            width_bins;
    logic                  error;
  } kb_roi_rec_t;

  // descriptor validity rules, in the order they are reported
  localparam int unsigned RuleCount = 28;

  typedef enum logic [4:0] {
    RuleOpcode,
    RuleReserved,
    RuleCodebookField,
    RuleCodebookWidth,
    RuleCodebookMode,
    RuleCodebookAlign,
    RuleAttnField,
    RuleAttnShape,
    RuleRoiField,
    RuleRoiShape,
    RuleKernel,
    RuleStride,
    RuleDilation,
    RuleSize,
    RuleAttnChannels,
    RuleChannels,
    RuleWeightWidth,
    RuleOffsetGroups,
    RuleTileShape,
    RulePool,
    RuleClip,
    RuleOutputMode,
    RuleAlign,
    RuleDeformLayout,
    RuleDeformPad,
    RuleAttnLayout,
    RuleAttnWindow,
    RuleRoiLayout
  } kb_rule_e;

  // The fetch unit reads a codebook, the decoder waits for its beat and the checker applies the
  // codebook rules on these conditions alone. They must agree, or the decoder waits for a beat
  // that never comes.
  function automatic logic kb_codebook_indexed(input kb_codebook_e field);
    return (field == CodebookIndex4) || (field == CodebookIndex2);
  endfunction

  function automatic logic kb_codebook_read(input kb_op_e opcode, input kb_codebook_e field);
    return (opcode <= OpMatmul) && kb_codebook_indexed(field);
  endfunction

  // The first failing rule gives the code. The attention fit rules, checked later by the
  // decoder, fall between the attention window and the ROI layout, which never meet in one
  // layer.
  function automatic kb_err_e kb_rule_code(input logic [RuleCount-1:0] failed);
    kb_err_e code;
    code = ErrNone;
    for (int r = RuleCount - 1; r >= 0; r--) begin
      if (failed[r]) begin
        unique case (kb_rule_e'(r))
          RuleOpcode:        code = ErrOpcode;
          RuleReserved:      code = ErrReserved;
          RuleCodebookField: code = ErrCodebookField;
          RuleCodebookWidth: code = ErrCodebookWidth;
          RuleCodebookMode:  code = ErrCodebookMode;
          RuleCodebookAlign: code = ErrCodebookAlign;
          RuleAttnField:     code = ErrAttnField;
          RuleAttnShape:     code = ErrAttnShape;
          RuleRoiField:      code = ErrRoiField;
          RuleRoiShape:      code = ErrRoiShape;
          RuleKernel:        code = ErrKernel;
          RuleStride:        code = ErrStride;
          RuleDilation:      code = ErrDilation;
          RuleSize:          code = ErrSize;
          RuleAttnChannels:  code = ErrAttnChannels;
          RuleChannels:      code = ErrChannels;
          RuleWeightWidth:   code = ErrWeightWidth;
          RuleOffsetGroups:  code = ErrOffsetGroups;
          RuleTileShape:     code = ErrTileShape;
          RulePool:          code = ErrPool;
          RuleClip:          code = ErrClip;
          RuleOutputMode:    code = ErrOutputMode;
          RuleAlign:         code = ErrAlign;
          RuleDeformLayout:  code = ErrDeformLayout;
          RuleDeformPad:     code = ErrDeformPad;
          RuleAttnLayout:    code = ErrAttnLayout;
          RuleAttnWindow:    code = ErrAttnWindow;
          default:           code = ErrRoiLayout;
        endcase
      end
    end
    return code;
  endfunction

  localparam int unsigned SpadWordBytes = 16;

  // parameters of one output-channel group
  function automatic kb_load_t kb_par_load(input logic [AxiAddrW-1:0] base, input logic buffer);
    kb_load_t load;
    load = '0;
    load.box.base = base;
    load.box.elem_bytes = 5'(SpadWordBytes);
    load.box.elem_last_bytes = 5'(SpadWordBytes);
    load.box.group_dim = 2'd3;
    load.box.count0 = 16'(ParWords);
    load.box.count1 = 16'd1;
    load.box.count2 = 16'd1;
    load.box.count3 = 16'd1;
    load.box.stride0 = 32'(SpadWordBytes);
    load.map.dst = DstPar;
    load.map.buffer = buffer;
    return load;
  endfunction

  // window of planar 16-byte pixels, one or more channel groups, into an activation buffer
  function automatic kb_load_t kb_window_load(
      input logic [AxiAddrW-1:0] base, input logic [15:0] width, input logic [15:0] height,
      input logic [31:0] row_stride, input logic [15:0] groups, input logic [31:0] group_stride,
      input logic buffer, input logic [HalfWidthW-1:0] half_width, input logic [PlaneW-1:0] plane,
      input logic [10:0] word_base);
    kb_load_t load;
    load = '0;
    load.box.base = base;
    load.box.elem_bytes = 5'(SpadWordBytes);
    load.box.elem_last_bytes = 5'(SpadWordBytes);
    load.box.group_dim = 2'd2;
    load.box.count0 = width;
    load.box.count1 = height;
    load.box.count2 = groups;
    load.box.count3 = 16'd1;
    load.box.stride0 = 32'(SpadWordBytes);
    load.box.stride1 = row_stride;
    load.box.stride2 = group_stride;
    load.map.dst = DstAct;
    load.map.buffer = buffer;
    load.map.x_dim = 2'd0;
    load.map.y_dim = 2'd1;
    load.map.half_width = half_width;
    load.map.plane = plane;
    load.map.word_base = word_base;
    return load;
  endfunction

  // pair chunks hold at most this many blocks of each group
  localparam int unsigned PairChunkBlocksMax = ChunkBlocksMax / 2;

  // A POST that drains both accumulator buffers frees C0 and C1 and P0 and P1 with one event
  // each, and a pair COMPUTE that is the last writer makes both buffers READY with two events,
  // its own buffer first.
  typedef struct packed {
    logic both;
    logic buffer;
  } kb_expect_t;

  // Load with its writer roles, kept by the scheduler. A first writer needs its buffer FREE,
  // a later one finds it FILLING, and only the last writer's completion makes it READY.
  typedef struct packed {
    kb_load_t load;
    logic     first;
    logic     last;
  } kb_cmd_load_t;

  // store with the end-of-descriptor mark kept by the scheduler
  typedef struct packed {
    kb_store_t store;
    logic      desc_last;
  } kb_cmd_store_t;

endpackage
