package kb_pkg;

  // array geometry
  localparam int unsigned ArrayRows = 16;
  localparam int unsigned ArrayCols = 32;
  localparam int unsigned ChanPerGroup = 16;
  localparam int unsigned AccW = 32;
  localparam int unsigned TilePixels = 128;
  localparam int unsigned PixelW = 7;
  localparam int unsigned BlockBytes = 512;
  localparam int unsigned ChunkBlocksMax = 32;

  // bus widths
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiReadIds = 16;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // activation scratchpad
  localparam int unsigned ActWordW = 128;
  localparam int unsigned ActBankWords = 1024;
  localparam int unsigned ActAddrW = 10;
  localparam int unsigned ActBanksPerBuf = 4;
  localparam int unsigned ActBanks = 8;
  localparam int unsigned ActBankW = 3;
  localparam int unsigned HalfWidthW = 9;
  localparam int unsigned PlaneW = 11;

  // weight scratchpad
  localparam int unsigned WgtWordW = 256;
  localparam int unsigned WgtBankWords = 512;
  localparam int unsigned WgtAddrW = 9;
  localparam int unsigned WgtHalfAddrW = 10;

  // parameter and offset buffers
  localparam int unsigned ParWords = 16;
  localparam int unsigned ParAddrW = 4;
  localparam int unsigned OfsWords = 512;
  localparam int unsigned OfsAddrW = 9;
  localparam int unsigned OfsWordW = 128;
  localparam int unsigned OfsRecordW = 7;

  // image coordinates
  localparam int unsigned DimW = 12;
  localparam int unsigned PosW = 14;
  localparam int unsigned GroupW = 8;
  localparam int unsigned TapW = 6;
  localparam int unsigned FracW = 6;
  localparam int unsigned RingIdxW = 12;

  // gather lines, in 16-byte units
  localparam int unsigned LineAlignW = 4;
  localparam int unsigned LineAddrW = AxiAddrW - LineAlignW;
  localparam int unsigned LineStrideW = 32 - LineAlignW;

  // descriptor ring
  localparam int unsigned DescBytes = 128;
  localparam int unsigned DescBeats = DescBytes / (AxiDataW / 8);
  localparam int unsigned DescW = DescBytes * 8;

  // reads of the command processor: descriptors, level tables and ROI records
  localparam int unsigned CmdReadTagW = 2;
  localparam int unsigned CmdReadLenW = 3;

  // attention sampling
  localparam int unsigned AttnLevels = 4;
  localparam int unsigned AttnLevelW = 2;
  localparam int unsigned AttnPointW = 2;
  localparam int unsigned AttnPointsMax = 16;
  localparam int unsigned QueryPointW = $clog2(AttnPointsMax);
  localparam int unsigned AttnPosW = 20;
  localparam int unsigned RefW = 16;
  localparam int unsigned AttnWeightW = 8;
  localparam int unsigned LevelTableBytes = 128;
  localparam int unsigned LevelTableBeats = LevelTableBytes / (AxiDataW / 8);
  localparam int unsigned AttnWindowMax = 256;
  localparam int unsigned OfsHalfWords = OfsWords / 2;
  localparam int unsigned OfsHalfAddrW = OfsAddrW - 1;

  // ROI alignment
  localparam int unsigned RoiMax = 1024;
  localparam int unsigned RoiIdxW = 10;
  localparam int unsigned RoiCountW = 11;
  localparam int unsigned RoiCoordW = 32;
  localparam int unsigned RoiFracW = 16;
  localparam int unsigned RoiSumW = 42;
  localparam int unsigned RoiOutWMax = 128;
  localparam int unsigned RoiOutHMax = 32;
  localparam int unsigned RoiRecordBytes = 32;
  localparam int unsigned RoiRecordBeats = RoiRecordBytes / (AxiDataW / 8);
  localparam int unsigned RoiGroupsMax = 16;

  // codebook weights
  localparam int unsigned CodebookEntries = 16;
  localparam int unsigned CodebookW = CodebookEntries * 8;
  localparam int unsigned CodebookAlign = 16;
  localparam int unsigned Index4BlockBytes = BlockBytes / 2;
  localparam int unsigned Index2BlockBytes = BlockBytes / 4;
  // depthwise element position in its weight word, up to eight 4-byte elements
  localparam int unsigned DwPositionW = 3;

  // scratchpad ECC, Hsiao (72, 64) with the data in the low 64 positions of a codeword
  localparam int unsigned EccDataW = 64;
  localparam int unsigned EccCheckW = 8;
  localparam int unsigned EccCodeW = EccDataW + EccCheckW;
  localparam int unsigned EccBitW = 7;
  localparam int unsigned EccCodewordW = 2;
  localparam int unsigned ActCodewords = ActWordW / EccDataW;
  localparam int unsigned WgtCodewords = WgtWordW / EccDataW;
  localparam int unsigned ActCheckW = ActCodewords * EccCheckW;
  localparam int unsigned WgtCheckW = WgtCodewords * EccCheckW;
  localparam int unsigned EccCountW = 16;
  localparam int unsigned EccEventCountW = 4;
  localparam int unsigned EccInitCycles = ActBankWords;

  // check bit i is the even parity of the data bits set in row i, row 7 first
  localparam logic [EccCheckW-1:0][EccDataW-1:0] EccCheckRows = {
      64'hf8ed_348d_221a_4420,
      64'h7cda_aa4a_9115_2210,
      64'h3eb6_5926_488c_9108,
      64'h1f71_c711_c443_8884,
      64'h8f0f_c0f0_3c20_7842,
      64'hc700_3ff0_03e0_07c1,
      64'he300_000f_ffe0_003f,
      64'hf100_0000_001f_ffff
  };

  typedef enum logic [3:0] {
    OpConv   = 4'd0,
    OpDwConv = 4'd1,
    OpDeform = 4'd2,
    OpMatmul = 4'd3,
    OpAttn   = 4'd4,
    OpRoi    = 4'd5
  } kb_op_e;

  // value 3 is refused by decode
  typedef enum logic [1:0] {
    CodebookPlain  = 2'd0,
    CodebookIndex4 = 2'd1,
    CodebookIndex2 = 2'd2
  } kb_codebook_e;

  typedef logic [CodebookEntries-1:0][7:0] kb_codebook_t;

  typedef enum logic [1:0] {
    PoolNone = 2'd0,
    Pool1x2  = 2'd1,
    Pool2x1  = 2'd2,
    Pool2x2  = 2'd3
  } kb_pool_e;

  typedef enum logic [7:0] {
    ErrNone          = 8'h00,
    ErrOpcode        = 8'h01,
    ErrReserved      = 8'h02,
    ErrKernel        = 8'h03,
    ErrStride        = 8'h04,
    ErrDilation      = 8'h05,
    ErrSize          = 8'h06,
    ErrTileShape     = 8'h07,
    ErrTileFit       = 8'h08,
    ErrOffsetGroups  = 8'h09,
    ErrAlign         = 8'h0a,
    ErrDeformLayout  = 8'h0b,
    ErrDeformPad     = 8'h0c,
    ErrChannels      = 8'h0d,
    ErrPool          = 8'h0e,
    ErrClip          = 8'h0f,
    ErrWeightWidth   = 8'h10,
    ErrOutputMode    = 8'h11,
    ErrAttnField     = 8'h12,
    ErrAttnShape     = 8'h13,
    ErrAttnChannels  = 8'h14,
    ErrAttnLayout    = 8'h15,
    ErrAttnWindow    = 8'h16,
    ErrAttnWindowFit = 8'h17,
    ErrAttnRecords   = 8'h18,
    ErrRoiField      = 8'h19,
    ErrRoiShape      = 8'h1a,
    ErrRoiLayout     = 8'h1b,
    ErrRoiRecord     = 8'h1c,
    ErrCodebookField = 8'h1d,
    ErrCodebookWidth = 8'h1e,
    ErrCodebookMode  = 8'h1f,
    ErrCodebookAlign = 8'h22,
    ErrEccAct        = 8'h23,
    ErrEccWgt        = 8'h24,
    ErrAxiRead       = 8'h20,
    ErrAxiWrite      = 8'h21,
    ErrTailRange     = 8'h30
  } kb_err_e;

  // register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIntStatus = 12'h00c;
  localparam logic [ApbAddrW-1:0] RegIntEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegRingBaseLo = 12'h014;
  localparam logic [ApbAddrW-1:0] RegRingBaseHi = 12'h018;
  localparam logic [ApbAddrW-1:0] RegRingSize = 12'h01c;
  localparam logic [ApbAddrW-1:0] RegRingHead = 12'h020;
  localparam logic [ApbAddrW-1:0] RegRingTail = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrCode = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrIndex = 12'h02c;
  localparam logic [ApbAddrW-1:0] RegPerfCycles = 12'h030;
  localparam logic [ApbAddrW-1:0] RegPerfMac = 12'h034;
  localparam logic [ApbAddrW-1:0] RegPerfCtrl = 12'h038;
  localparam logic [ApbAddrW-1:0] RegPerfStallEmpty = 12'h03c;
  localparam logic [ApbAddrW-1:0] RegPerfStallMiss = 12'h040;
  localparam logic [ApbAddrW-1:0] RegPerfStallWeight = 12'h044;
  localparam logic [ApbAddrW-1:0] RegPerfStallHazard = 12'h048;
  localparam logic [ApbAddrW-1:0] RegPerfReadsPeak = 12'h04c;
  localparam logic [ApbAddrW-1:0] RegPerfReadsSum = 12'h050;
  localparam logic [ApbAddrW-1:0] RegErrRoi = 12'h054;
  localparam logic [ApbAddrW-1:0] RegEccStatus = 12'h058;
  localparam logic [ApbAddrW-1:0] RegEccCeLoc = 12'h05c;
  localparam logic [ApbAddrW-1:0] RegEccUeLoc = 12'h060;
  localparam logic [ApbAddrW-1:0] RegEccCeCount = 12'h064;
  localparam logic [ApbAddrW-1:0] RegEccInject = 12'h068;
  localparam logic [ApbAddrW-1:0] RegEccInjectLoc = 12'h06c;
  localparam logic [ApbAddrW-1:0] RegClientCtrl = 12'h070;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4b42_0100;
  localparam int unsigned RingSizeLog2Max = 12;

  // interrupt status bits
  localparam int unsigned IntDone = 0;
  localparam int unsigned IntError = 1;
  localparam int unsigned IntAborted = 2;
  localparam int unsigned IntW = 4;
  localparam int unsigned IntEccCe = 3;

  // descriptor, one 32-bit word each, listed from word 31 down to word 0
  typedef struct packed {
    logic [4:0]   reserved;
    kb_codebook_e codebook;
    logic         reserved_b24;
    logic [7:0]   pad_value;
    logic         out_offsets;
    kb_pool_e     pool;
    logic         relu;
    logic [1:0]   offset_groups_log2;
    logic         offset_src_mem;
    logic         mask_en;
    logic         reserved_bit;
    logic         fence;
    logic         irq_en;
    logic         wgt_int4;
    kb_op_e       opcode;
  } kb_desc_ctrl_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic [3:0] margin;
    logic [4:0] pad_left;
    logic [4:0] pad_top;
    logic [2:0] dil_w;
    logic [2:0] dil_h;
    logic [1:0] stride_w;
    logic [1:0] stride_h;
    logic [2:0] kernel_w;
    logic [2:0] kernel_h;
  } kb_desc_geom_t;

  typedef struct packed {
    logic [3:0]      reserved_hi;
    logic [DimW-1:0] hi;
    logic [3:0]      reserved_lo;
    logic [DimW-1:0] lo;
  } kb_desc_pair_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] out_zero_point;
    logic [7:0] tile_h;
    logic [7:0] tile_w;
  } kb_desc_tile_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  clip_max;
    logic [7:0]  clip_min;
  } kb_desc_clip_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  hi;
  } kb_desc_addr_hi_t;

  // word 7, reserved in every mode but attention sampling
  typedef struct packed {
    logic [10:0] reserved_hi;
    logic [4:0]  heads;
    logic        reserved_b15;
    logic [6:0]  head_size;
    logic        reserved_b7;
    logic [2:0]  points;
    logic        reserved_b3;
    logic [2:0]  levels;
  } kb_desc_attn_t;

  // word 7 of an ROI-alignment descriptor
  typedef struct packed {
    logic [4:0]           reserved_hi;
    logic [RoiCountW-1:0] rois;
    logic [13:0]          reserved_lo;
    logic [1:0]           samples_log2;
  } kb_desc_roi_t;

  typedef struct packed {
    kb_desc_addr_hi_t codebook_base_hi;
    logic [31:0]      codebook_base_lo;
    kb_desc_addr_hi_t ofs_par_base_hi;
    logic [31:0]      ofs_par_base_lo;
    kb_desc_addr_hi_t ofs_wgt_base_hi;
    logic [31:0]      ofs_wgt_base_lo;
    logic [31:0]      ofs_row_stride;
    logic [31:0]      ofs_pixel_stride;
    kb_desc_addr_hi_t ofs_base_hi;
    logic [31:0]      ofs_base_lo;
    kb_desc_addr_hi_t par_base_hi;
    logic [31:0]      par_base_lo;
    kb_desc_addr_hi_t wgt_base_hi;
    logic [31:0]      wgt_base_lo;
    logic [31:0]      out_group_stride;
    logic [31:0]      out_row_stride;
    logic [31:0]      out_pixel_stride;
    kb_desc_addr_hi_t out_base_hi;
    logic [31:0]      out_base_lo;
    logic [31:0]      in_group_stride;
    logic [31:0]      in_row_stride;
    logic [31:0]      in_pixel_stride;
    kb_desc_addr_hi_t in_base_hi;
    logic [31:0]      in_base_lo;
    kb_desc_attn_t    attn;
    kb_desc_clip_t    clip;
    kb_desc_tile_t    tile;
    kb_desc_pair_t    out_size;
    kb_desc_pair_t    channels;
    kb_desc_pair_t    in_size;
    kb_desc_geom_t    geom;
    kb_desc_ctrl_t    ctrl;
  } kb_desc_t;

  // one level of the attention level table in memory, word 7 down to word 0
  typedef struct packed {
    logic [31:0]      reserved_w7;
    kb_desc_pair_t    window_size;
    kb_desc_pair_t    window_origin;
    kb_desc_pair_t    size;
    logic [31:0]      group_stride;
    logic [31:0]      row_stride;
    kb_desc_addr_hi_t base_hi;
    logic [31:0]      base_lo;
  } kb_level_desc_t;

  typedef kb_level_desc_t [AttnLevels-1:0] kb_level_table_t;

  // one ROI record in memory, word 7 down to word 0, coordinates in signed Q16.16 pixels
  typedef struct packed {
    logic [7:0]                  reserved;
    logic [DimW-1:0]             window_h;
    logic [DimW-1:0]             window_w;
    logic [7:0]                  width_bins;
    logic [DimW-1:0]             window_y;
    logic [DimW-1:0]             window_x;
    logic signed [RoiCoordW-1:0] v_y;
    logic signed [RoiCoordW-1:0] v_x;
    logic signed [RoiCoordW-1:0] u_y;
    logic signed [RoiCoordW-1:0] u_x;
    logic signed [RoiCoordW-1:0] p0_y;
    logic signed [RoiCoordW-1:0] p0_x;
  } kb_roi_desc_t;

  // sample positions of one ROI: first sample, step along a bin row, step down a bin column
  typedef struct packed {
    logic signed [RoiCoordW-1:0] v_y;
    logic signed [RoiCoordW-1:0] v_x;
    logic signed [RoiCoordW-1:0] u_y;
    logic signed [RoiCoordW-1:0] u_x;
    logic signed [RoiCoordW-1:0] p0_y;
    logic signed [RoiCoordW-1:0] p0_x;
  } kb_roi_affine_t;

  // decoded level, memory addresses and strides in 16-byte units
  typedef struct packed {
    logic [LineAddrW-1:0]   line_base;
    logic [LineStrideW-1:0] line_row_stride;
    logic [LineStrideW-1:0] line_group_stride;
    logic [DimW-1:0]        width;
    logic [DimW-1:0]        height;
    logic [DimW-1:0]        window_x;
    logic [DimW-1:0]        window_y;
    logic [HalfWidthW-1:0]  window_w;
    logic [HalfWidthW-1:0]  window_h;
    logic [HalfWidthW-1:0]  half_width;
    logic [ActAddrW-1:0]    spad_base;
  } kb_level_t;

  // buffer tokens
  typedef enum logic [1:0] {
    RoleNone  = 2'd0,
    RoleWrite = 2'd1,
    RoleRead  = 2'd2
  } kb_role_kind_e;

  typedef struct packed {
    kb_role_kind_e kind;
    logic          first;
    logic          last;
  } kb_role_t;

  typedef enum logic [1:0] {
    LoadAct = 2'd0,
    LoadWgt = 2'd1,
    LoadPof = 2'd2
  } kb_load_class_e;

  localparam int unsigned LoadClasses = 3;

  typedef enum logic [2:0] {
    DstAct  = 3'd0,
    DstWgt  = 3'd1,
    DstPar  = 3'd2,
    DstOfs  = 3'd3,
    DstDesc = 3'd4,
    DstLine = 3'd5,
    DstRec  = 3'd6
  } kb_dst_e;

  // 4-D memory box, dimension 0 fastest
  typedef struct packed {
    logic [AxiAddrW-1:0] base;
    logic [4:0]          elem_bytes;
    logic [4:0]          elem_last_bytes;
    logic [1:0]          group_dim;
    logic [15:0]         count0;
    logic [15:0]         count1;
    logic [15:0]         count2;
    logic [15:0]         count3;
    logic [31:0]         stride0;
    logic [31:0]         stride1;
    logic [31:0]         stride2;
    logic [31:0]         stride3;
  } kb_dma_box_t;

  // On-chip side of a load. A DstAct word address is word_base plus the scratchpad map, and
  // word_base is nonzero only for attention windows. DstRec names the offset-buffer half in
  // buffer and the word in the half in word_base and the word strides.
  typedef struct packed {
    kb_dst_e               dst;
    logic                  buffer;
    logic [1:0]            x_dim;
    logic [1:0]            y_dim;
    logic [HalfWidthW-1:0] half_width;
    logic [PlaneW-1:0]     plane;
    logic [10:0]           word_base;
    logic [10:0]           word_stride1;
    logic [10:0]           word_stride2;
    logic [10:0]           word_stride3;
  } kb_onchip_map_t;

  typedef struct packed {
    kb_dma_box_t    box;
    kb_onchip_map_t map;
  } kb_load_t;

  typedef struct packed {kb_dma_box_t box;} kb_store_t;

  typedef struct packed {
    kb_op_e                  op;
    logic                    int4;
    logic                    deform_phase;
    logic                    mask_en;
    logic [1:0]              offset_groups_log2;
    logic [2:0]              kernel_h;
    logic [2:0]              kernel_w;
    logic [1:0]              stride_h;
    logic [1:0]              stride_w;
    logic [2:0]              dil_h;
    logic [2:0]              dil_w;
    logic [7:0]              tile_w;
    logic [7:0]              tile_h;
    logic signed [PosW-1:0]  origin_y;
    logic signed [PosW-1:0]  origin_x;
    logic signed [PosW-1:0]  window_y;
    logic signed [PosW-1:0]  window_x;
    logic [DimW-1:0]         in_h;
    logic [DimW-1:0]         in_w;
    logic [HalfWidthW-1:0]   half_width;
    logic [PlaneW-1:0]       plane;
    logic [7:0]              pad_value;
    logic                    a_buffer;
    logic                    w_buffer;
    logic                    c_buffer;
    logic [GroupW-1:0]       first_group;
    logic [TapW-1:0]         first_tap;
    logic [5:0]              blocks;
    logic                    c_first;
    logic                    c_last;
    logic                    a_last;
    logic                    group_odd;
    logic [GroupW-1:0]       group_last;
    // deformable phase, line addresses in 16-byte units
    logic                    pair;
    logic [GroupW-1:0]       ofs_group_size;
    logic [GroupW-1:0]       slice_first_group;
    logic                    o_last;
    logic [LineAddrW-1:0]    line_base;
    logic [LineStrideW-1:0]  line_row_stride;
    logic [LineStrideW-1:0]  line_group_stride;
    logic [HalfWidthW-1:0]   window_h;
    logic [HalfWidthW-1:0]   window_w;
    // attention sampling
    logic                    level_entry;
    logic [AttnLevelW-1:0]   level;
    logic [AttnLevelW-1:0]   levels_last;
    logic [AttnPointW-1:0]   points_last;
    logic                    o_half;
    logic                    a_unused;
    logic [OfsHalfAddrW-1:0] ref_word;
    // ROI alignment
    logic                    roi_entry;
    logic                    roi_restart;
    logic [1:0]              roi_samples_log2;
    logic [7:0]              roi_width_bins;
    // codebook weights
    logic                    codebook_entry;
    kb_codebook_e            codebook;
    logic [DwPositionW-1:0]  dw_position;
  } kb_compute_t;

  typedef struct packed {
    logic       c_buffer;
    logic       p_buffer;
    logic [7:0] tile_w;
    logic [7:0] tile_h;
    logic [1:0] groups;
    logic [4:0] last_group_channels;
    logic       pixel_major;
    kb_pool_e   pool;
    logic       relu;
    logic [7:0] out_zero_point;
    logic [7:0] clip_min;
    logic [7:0] clip_max;
    logic       offsets_mode;
    logic       offsets_store;
    logic       c_both;
    logic [1:0] offset_groups_log2;
    logic [1:0] og_index;
    logic       o_first;
    logic       o_last;
    // a single-group POST of the accumulator's and parameters' upper 16 channels
    logic       group_high;
  } kb_post_t;

  // compute pipeline tags
  typedef struct packed {
    logic [PixelW-1:0]      pixel;
    logic                   c_buffer;
    logic                   pass_start;
    logic                   first_pass;
    logic                   c_done;
    logic                   a_done;
    logic                   a_buffer;
    logic                   instr_last;
    // deformable pairs and INT4 staging
    logic                   stage_low;
    logic                   replay;
    logic                   replay_write;
    logic                   acc_map_low;
    // attention points and ROI samples, reduced per query or bin and group
    logic                   attn;
    logic                   point_last;
    logic                   roi;
    logic [QueryPointW-1:0] query_last_point;
  } kb_step_tag_t;

  // tile sequencer to address generator
  typedef struct packed {
    kb_step_tag_t           tag;
    logic signed [PosW-1:0] pos_y;
    logic signed [PosW-1:0] pos_x;
    logic [GroupW-1:0]      group;
    logic [TapW-1:0]        tap;
    logic                   int4;
    logic                   deform;
    logic                   mask_en;
    logic signed [PosW-1:0] window_y;
    logic signed [PosW-1:0] window_x;
    logic [DimW-1:0]        in_h;
    logic [DimW-1:0]        in_w;
    logic [HalfWidthW-1:0]  half_width;
    logic [PlaneW-1:0]      plane;
    logic [7:0]             pad_value;
    logic                   second_absent;
  } kb_step_t;

  // Per-step fields of an attention point, beside kb_step_t and kb_deform_step_t. The level's
  // size, window origin and half width ride in kb_step_t and its window size, memory base and
  // strides in kb_deform_step_t, with their deformable meaning.
  typedef struct packed {
    logic [AttnLevelW-1:0]      level;
    logic [AttnPointW-1:0]      point;
    logic                       o_half;
    logic [ActAddrW-1:0]        spad_base;
    // point index in the tile's records, two points to a word
    logic [OfsHalfAddrW:0]      record;
    logic signed [AttnPosW-1:0] base_y;
    logic signed [AttnPosW-1:0] base_x;
    // s = 1, 2 or 4 samples per bin side of an ROI step, whose weight is 256 / s^2
    logic [1:0]                 samples_log2;
    // An ROI window loaded with all groups of its ROI has its banks mapped by its own group's
    // parity, one loaded alone by group 0.
    logic                       load_group_odd;
  } kb_attn_step_t;

  // tile sequencer to address generator: where a tile's reference points sit in its half
  typedef struct packed {
    logic                    o_half;
    logic [OfsHalfAddrW-1:0] word;
    logic [7:0]              queries;
  } kb_ref_request_t;

  // address generator to tile sequencer, one query's reference point
  typedef struct packed {
    logic [RefW-1:0] ry;
    logic [RefW-1:0] rx;
  } kb_ref_point_t;

  // one scratchpad read lane
  typedef struct packed {
    logic                en;
    logic [1:0]          bank;
    logic [ActAddrW-1:0] addr;
  } kb_act_lane_t;

  // address generator to gather queue
  typedef struct packed {
    kb_step_tag_t       tag;
    kb_act_lane_t [3:0] lane;
    logic [3:0]         corner_valid;
    logic [FracW-1:0]   frac_y;
    logic [FracW-1:0]   frac_x;
    logic [7:0]         mask;
    logic               mask_en;
    logic               integer_pos;
    logic               int4;
    logic               pad;
    logic [7:0]         pad_value;
    logic               hit;
    logic [4:0]         slot;
  } kb_sample_t;

  // gather read stage to interpolator
  typedef struct packed {
    kb_step_tag_t             tag;
    logic [3:0][ActWordW-1:0] corner;
    logic [3:0]               corner_valid;
    logic [FracW-1:0]         frac_y;
    logic [FracW-1:0]         frac_x;
    logic [7:0]               mask;
    logic                     mask_en;
    logic                     integer_pos;
    logic                     int4;
    logic                     pad;
    logic [7:0]               pad_value;
  } kb_blend_in_t;

  // weight fields of the step, a cycle ahead of kb_blend_in_t
  typedef struct packed {
    logic [3:0]       corner_valid;
    logic [FracW-1:0] frac_y;
    logic [FracW-1:0] frac_x;
    logic [7:0]       mask;
    logic             mask_en;
  } kb_blend_frac_t;

  // interpolator to MAC array
  typedef struct packed {
    kb_step_tag_t          tag;
    logic                  int4;
    logic [2*ActWordW-1:0] data;
  } kb_act_vec_t;

  // MAC array to accumulator
  typedef struct packed {
    logic [PixelW-1:0] pixel;
    logic              c_buffer;
    logic              first_pass;
    logic              acc_map_low;
  } kb_acc_read_t;

  typedef struct packed {
    logic [PixelW-1:0]              pixel;
    logic                           c_buffer;
    logic                           first_pass;
    logic                           c_done;
    logic                           acc_map_low;
    logic [ArrayCols-1:0][AccW-1:0] sum;
    logic [ArrayCols-1:0][AccW-1:0] carry;
  } kb_acc_csa_t;

  // DMA on-chip write
  typedef struct packed {
    kb_dst_e             dst;
    logic [ActBankW-1:0] bank;
    logic [10:0]         addr;
    logic                wide;
    logic [WgtWordW-1:0] data;
  } kb_dma_wr_t;

  // offset buffer write, one 16-byte word with a strobe per 4 bytes
  typedef struct packed {
    logic [OfsAddrW-1:0] addr;
    logic [OfsWordW-1:0] data;
    logic [OfsWordW/32-1:0] strobe;
  } kb_ofs_wr_t;

  // why no sample left the sample queue in a cycle, at most one bit set
  typedef struct packed {
    logic empty;
    logic miss;
    logic weight;
    logic hazard;
  } kb_stall_t;

  // store stream from the post-processor
  typedef struct packed {
    logic [ActWordW-1:0] data;
    logic                last;
  } kb_store_word_t;

  // token events to the command processor, each a one-cycle pulse
  typedef struct packed {
    logic [LoadClasses-1:0] load_done;
    logic                   a_free;
    logic                   a_free_buffer;
    logic                   w_free;
    logic                   w_free_buffer;
    logic                   c_ready;
    logic                   c_ready_buffer;
    logic                   c_free;
    logic                   c_free_buffer;
    logic                   p_free;
    logic                   p_free_buffer;
    logic                   o_ready;
    logic                   o_free;
    logic                   o_free_half;
    logic                   store_done;
  } kb_events_t;

  // two clients, each with its own ring, registers and interrupt
  localparam int unsigned Clients = 2;
  localparam int unsigned ClientW = 1;

  // CLIENT_CTRL: a priority per client (1 is high) and the preemption enable
  typedef struct packed {
    logic [Clients-1:0] high;
    logic               preempt;
  } kb_client_ctrl_t;

  // host interface to command processor, one of each per client
  typedef struct packed {
    logic [AxiAddrW-1:7] ring_base;
    logic [3:0]          ring_size_log2;
    logic [RingIdxW-1:0] ring_tail;
    logic                enable;
  } kb_host_cfg_t;

  typedef struct packed {
    logic ring_reset;
    logic abort_request;
    logic error_clear;
  } kb_host_cmd_t;

  typedef struct packed {
    logic [RingIdxW-1:0] head;
    logic                busy;
    logic                halted;
    logic                aborting;
    logic                draining;
    logic                done_event;
    logic                error_event;
    logic [7:0]          error_code;
    logic [RingIdxW-1:0] error_index;
    logic [RoiIdxW-1:0]  error_roi;
    logic                abort_event;
    logic                preempted;
  } kb_cmd_status_t;

  typedef enum logic {
    EccMemAct = 1'b0,
    EccMemWgt = 1'b1
  } kb_ecc_mem_e;

  // one codeword of a scratchpad word, as the location registers show it
  typedef struct packed {
    logic [ActBankW-1:0]     bank;
    logic [EccCodewordW-1:0] codeword;
    logic [ActAddrW-1:0]     word;
  } kb_ecc_loc_t;

  // decoded reads of one scratchpad in one cycle; the locations are those of the lowest bank,
  // then the lowest codeword, in error
  typedef struct packed {
    logic                      ce;
    logic [EccEventCountW-1:0] ce_count;
    kb_ecc_loc_t               ce_loc;
    logic                      ue;
    kb_ecc_loc_t               ue_loc;
    logic                      drain;
  } kb_ecc_event_t;

  // injection register, held by the host interface until a DMA write takes it
  typedef struct packed {
    logic                    arm;
    kb_ecc_mem_e             mem;
    logic [EccCodewordW-1:0] codeword;
    logic                    double_bit;
    logic [EccBitW-1:0]      bit_a;
    logic [EccBitW-1:0]      bit_b;
  } kb_ecc_inject_t;

  typedef struct packed {
    logic        valid;
    kb_ecc_loc_t loc;
  } kb_ecc_taken_t;

  typedef struct packed {
    logic [ActBankW-1:0] bank;
    logic [ActAddrW-1:0] addr;
  } kb_act_loc_t;

  // bank {buffer, y[0], x[0] ^ g[0]}, word g * plane + (y >> 1) * half_width + (x >> 1)
  function automatic kb_act_loc_t kb_act_map(
      input logic buffer, input logic [HalfWidthW-1:0] x, input logic [HalfWidthW-1:0] y,
      input logic [GroupW-1:0] g, input logic [HalfWidthW-1:0] half_width,
      input logic [PlaneW-1:0] plane);
    kb_act_loc_t loc;
    logic [ActAddrW-1:0] group_base;
    logic [ActAddrW-1:0] row_base;
    logic [ActAddrW-1:0] column;
    group_base = ActAddrW'(g * plane);
    row_base = ActAddrW'(y[HalfWidthW-1:1] * half_width);
    column = ActAddrW'(x[HalfWidthW-1:1]);
    loc.bank = {buffer, y[0], x[0] ^ g[0]};
    loc.addr = group_base + row_base + column;
    return loc;
  endfunction

  // A level entry of the COMPUTE queue carries one decoded level in the geometry fields of a
  // deformable COMPUTE, with the scratchpad base in plane, so the queue does not widen.
  function automatic kb_compute_t kb_level_entry(input kb_level_t level,
                                                 input logic [AttnLevelW-1:0] index);
    kb_compute_t entry;
    entry                   = '0;
    entry.op                = OpAttn;
    entry.level_entry       = 1'b1;
    entry.level             = index;
    entry.line_base         = level.line_base;
    entry.line_row_stride   = level.line_row_stride;
    entry.line_group_stride = level.line_group_stride;
    entry.in_w              = level.width;
    entry.in_h              = level.height;
    entry.window_x          = PosW'(level.window_x);
    entry.window_y          = PosW'(level.window_y);
    entry.window_w          = level.window_w;
    entry.window_h          = level.window_h;
    entry.half_width        = level.half_width;
    entry.plane             = PlaneW'(level.spad_base);
    return entry;
  endfunction

  function automatic kb_level_t kb_entry_level(input kb_compute_t entry);
    kb_level_t level;
    level.line_base         = entry.line_base;
    level.line_row_stride   = entry.line_row_stride;
    level.line_group_stride = entry.line_group_stride;
    level.width             = entry.in_w;
    level.height            = entry.in_h;
    level.window_x          = DimW'(entry.window_x);
    level.window_y          = DimW'(entry.window_y);
    level.window_w          = entry.window_w;
    level.window_h          = entry.window_h;
    level.half_width        = entry.half_width;
    level.spad_base         = ActAddrW'(entry.plane);
    return level;
  endfunction

  // An ROI entry of the COMPUTE queue carries P0, u and v in the map fields of an ROI COMPUTE,
  // which the entry itself does not use, so the queue does not widen.
  function automatic kb_compute_t kb_roi_entry(input kb_roi_affine_t affine);
    kb_compute_t entry;
    entry = '0;
    entry.op = OpRoi;
    entry.roi_entry = 1'b1;
    {entry.line_base, entry.line_row_stride, entry.line_group_stride, entry.origin_y,
     entry.origin_x, entry.window_y, entry.window_x, entry.in_h, entry.in_w, entry.half_width,
     entry.plane} = affine;
    return entry;
  endfunction

  function automatic kb_roi_affine_t kb_entry_roi(input kb_compute_t entry);
    return {
      entry.line_base,
      entry.line_row_stride,
      entry.line_group_stride,
      entry.origin_y,
      entry.origin_x,
      entry.window_y,
      entry.window_x,
      entry.in_h,
      entry.in_w,
      entry.half_width,
      entry.plane
    };
  endfunction

  // A codebook entry of the COMPUTE queue carries the layer's 16 entries in the line, position
  // and pad fields, which the entry itself does not use, so the queue does not widen.
  function automatic kb_compute_t kb_codebook_entry(input kb_codebook_t codebook);
    kb_compute_t entry;
    entry = '0;
    entry.codebook_entry = 1'b1;
    {entry.line_base, entry.line_row_stride, entry.line_group_stride, entry.origin_y,
     entry.origin_x, entry.pad_value} = codebook;
    return entry;
  endfunction

  function automatic kb_codebook_t kb_entry_codebook(input kb_compute_t entry);
    return {
      entry.line_base,
      entry.line_row_stride,
      entry.line_group_stride,
      entry.origin_y,
      entry.origin_x,
      entry.pad_value
    };
  endfunction

  function automatic logic [AxiAddrW-1:0] kb_desc_addr(input logic [31:0] lo, input logic [7:0] hi);
    return {hi, lo};
  endfunction

endpackage
