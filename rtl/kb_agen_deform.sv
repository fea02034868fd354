module kb_agen_deform
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_all_clear_i,
    input  logic            seq_agen_step_valid_i,
    input  kb_step_t        seq_agen_step_i,
    input  kb_deform_step_t seq_agen_deform_i,
    input  kb_attn_step_t   seq_agen_attn_i,
    output logic            seq_agen_step_ready_o,
    input  logic            seq_agen_ref_req_valid_i,
    input  kb_ref_request_t seq_agen_ref_req_i,
    output logic            seq_agen_ref_req_ready_o,
    output logic            agen_seq_ref_valid_o,
    output kb_ref_point_t   agen_seq_ref_o,
    input  logic            agen_seq_ref_ready_i,
    output logic            agen_gather_sample_valid_o,
    output kb_sample_t      agen_gather_sample_o,
    output kb_gather_line_t agen_gather_line_o,
    input  logic            agen_gather_sample_ready_i,
    input  logic            dma_spad_wr_valid_i,
    input  kb_dma_wr_t      dma_spad_wr_i,
    input  logic            vpu_agen_ofs_wr_valid_i,
    input  kb_ofs_wr_t      vpu_agen_ofs_wr_i,
    output logic            agen_cmd_o_free_o,
    output logic            agen_cmd_o_free_half_o,
    output logic            deform_busy_o
);

  localparam int unsigned Corners = 4;
  localparam int unsigned TapSlotW = 32;
  localparam int unsigned MaskByte = 4;
  localparam int unsigned FracPosW = AttnPosW + 1;
  localparam int unsigned WindowW = CoordW + 1;
  localparam int unsigned Lanes = OfsWordW / 32;
  localparam int unsigned LaneW = OfsWordW / Lanes;
  localparam int unsigned HalfWords = OfsWords / 2;
  localparam int unsigned HalfAddrW = OfsAddrW - 1;
  localparam logic [TapW-1:0] LastTap = TapW'(8);
  localparam logic [1:0] MaskWord = 2'd2;
  localparam logic [MaskW:0] RoiWeightOne = (MaskW + 1)'(256);

  typedef struct packed {
    kb_step_tag_t               tag;
    logic                       plain;
    logic                       offsets_odd;
    logic                       mask_odd;
    logic [1:0]                 offset_slot;
    logic signed [FracPosW-1:0] pos_y;
    logic signed [FracPosW-1:0] pos_x;
    logic [GroupW-1:0]          group;
    logic [TapW-1:0]            tap;
    logic                       mask_en;
    logic signed [PosW-1:0]     window_y;
    logic signed [PosW-1:0]     window_x;
    logic [DimW-1:0]            in_h;
    logic [DimW-1:0]            in_w;
    logic [HalfWidthW-1:0]      half_width;
    logic [PlaneW-1:0]          plane;
    logic [1:0]                 samples_log2;
    logic                       load_group_odd;
    kb_deform_step_t            deform;
  } read_t;

  typedef struct packed {
    read_t                    step;
    logic signed [CoordW-1:0] y0;
    logic signed [CoordW-1:0] x0;
    logic [FracW-1:0]         frac_y;
    logic [FracW-1:0]         frac_x;
    logic [MaskW-1:0]         mask;
  } position_t;

  typedef struct packed {
    read_t                    step;
    logic signed [CoordW-1:0] y0;
    logic signed [CoordW-1:0] x0;
    logic [FracW-1:0]         frac_y;
    logic [FracW-1:0]         frac_x;
    logic [MaskW-1:0]         mask;
    logic [Corners-1:0]       in_image;
    logic [Corners-1:0]       corner_valid;
    logic                     hit;
    logic [HalfWidthW-1:0]    window_row;
    logic [HalfWidthW-1:0]    window_column;
  } corner_t;

  // offset buffer
  logic                             dma_write;
  logic                             record_write;
  logic                             even_read;
  logic                             odd_read;
  logic                             even_conflict;
  logic                             odd_conflict;
  logic            [ HalfAddrW-1:0] record_addr;
  logic                             ref_want;
  logic                             ref_half;
  logic            [ HalfAddrW-1:0] ref_addr;
  logic                             ref_grant;
  logic                             ref_even;
  logic                             ref_odd;
  logic                             ofs_write;
  logic            [  OfsAddrW-1:0] ofs_write_addr;
  logic            [  OfsWordW-1:0] ofs_write_data;
  logic            [     Lanes-1:0] ofs_write_strobe;
  logic                             even_write;
  logic                             odd_write;
  logic            [ HalfAddrW-1:0] write_half_addr;
  logic                             step_reads;
  logic                             read_fire;
  logic                             read_upper;
  logic            [OfsRecordW-1:0] read_record;
  logic            [ HalfAddrW-1:0] even_addr;
  logic            [ HalfAddrW-1:0] odd_addr;
  logic            [  OfsWordW-1:0] even_rd_data;
  logic            [  OfsWordW-1:0] odd_rd_data;

  // pipeline
  logic                             accept;
  logic                             valid_q1;
  read_t                            read_q1;
  read_t                            read_d1;
  logic                             fresh_q1;
  logic                             fresh_attn_q1;
  logic                             even_fresh;
  logic                             odd_fresh;
  logic            [  OfsWordW-1:0] even_word_q1;
  logic            [  OfsWordW-1:0] odd_word_q1;
  logic            [  OfsWordW-1:0] even_word;
  logic            [  OfsWordW-1:0] odd_word;
  logic            [  OfsWordW-1:0] offsets_word;
  logic            [  OfsWordW-1:0] mask_word;
  logic signed     [   OffsetW-1:0] offset_y;
  logic signed     [   OffsetW-1:0] offset_x;
  logic signed     [  FracPosW-1:0] frac_pos_y;
  logic signed     [  FracPosW-1:0] frac_pos_x;
  logic                             valid_q2;
  position_t                        position_q2;
  position_t                        position_d2;
  logic                             valid_q3;
  corner_t                          corner_q3;
  corner_t                          corner_d3;
  logic                             valid_q4;
  kb_sample_t                       sample_q4;
  kb_sample_t                       sample_d4;
  kb_gather_line_t                  line_q4;
  kb_gather_line_t                  line_d4;
  logic                             free_q1;
  logic                             free_q2;
  logic                             free_q3;
  logic                             free_q4;
  logic                             o_free_q;
  logic                             o_free_half_q;

  logic signed     [   WindowW-1:0] window_y0;
  logic signed     [   WindowW-1:0] window_x0;
  logic            [           1:0] row_in_image;
  logic            [           1:0] column_in_image;
  logic            [           1:0] row_in_window;
  logic            [           1:0] column_in_window;
  logic            [   Corners-1:0] weight_nonzero;
  logic            [   Corners-1:0] in_window;
  kb_act_loc_t     [   Corners-1:0] corner_loc;
  logic            [    GroupW-1:0] map_group;
  logic            [  ActAddrW-1:0] map_base;
  logic            [    PlaneW-1:0] map_plane;

  // Offset buffer writes: even words in one memory, odd words in the other, word 2 also as
  // word 3. An attention half is one memory, named by the write's bank.
  assign dma_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstOfs);
  assign record_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstRec);
  assign ofs_write = dma_write || record_write || vpu_agen_ofs_wr_valid_i;
  assign ofs_write_addr = (dma_write || record_write) ? dma_spad_wr_i.addr[OfsAddrW-1:0]
      : vpu_agen_ofs_wr_i.addr;
  assign ofs_write_data = (dma_write || record_write) ? dma_spad_wr_i.data[OfsWordW-1:0]
      : vpu_agen_ofs_wr_i.data;
  assign ofs_write_strobe = vpu_agen_ofs_wr_valid_i ? vpu_agen_ofs_wr_i.strobe : '1;

  always_comb begin
    if (record_write) begin
      even_write = !dma_spad_wr_i.bank[0];
      odd_write = dma_spad_wr_i.bank[0];
      write_half_addr = ofs_write_addr[HalfAddrW-1:0];
    end else begin
      even_write = ofs_write && !ofs_write_addr[0];
      odd_write = ofs_write && (ofs_write_addr[0] || (ofs_write_addr[1:0] == MaskWord));
      write_half_addr = {ofs_write_addr[OfsAddrW-1:2], ofs_write_addr[1]};
    end
  end

  // read of a step: record pixel * G + group
  always_comb begin
    unique case (seq_agen_deform_i.offset_groups_log2)
      2'd1:
      read_record = {seq_agen_step_i.tag.pixel[OfsRecordW-2:0], seq_agen_deform_i.ofs_group[0]};
      2'd2: read_record = {seq_agen_step_i.tag.pixel[OfsRecordW-3:0], seq_agen_deform_i.ofs_group};
      default: read_record = seq_agen_step_i.tag.pixel;
    endcase
  end

  // Taps 0 to 3 read words 0 and 3, taps 4 to 7 words 1 and 2, tap 8 word 2. An attention
  // point reads its half's word with the even point of the pair and reuses it for the odd one.
  // Its dy and dx sit where tap 0 or 2 has them and its weight where tap 0 or 8 has its mask.
  // An ROI sample has no record.
  assign read_upper  = (seq_agen_step_i.tap >= TapW'(4));
  assign record_addr = seq_agen_attn_i.record[HalfAddrW:1];

  always_comb begin
    if (seq_agen_step_i.tag.attn) begin
      step_reads = !seq_agen_attn_i.record[0] && !seq_agen_step_i.tag.roi;
      even_read  = !seq_agen_attn_i.o_half;
      odd_read   = seq_agen_attn_i.o_half;
    end else begin
      step_reads = !seq_agen_step_i.tag.replay && !seq_agen_step_i.second_absent;
      even_read  = 1'b1;
      odd_read   = 1'b1;
    end
  end

  // Replay steps, absent groups and odd points read nothing, so only the others wait for a
  // write to a memory that they read.
  assign even_conflict = even_read && even_write;
  assign odd_conflict = odd_read && odd_write;
  assign seq_agen_step_ready_o = free_q1 && !(step_reads && (even_conflict || odd_conflict));
  assign accept = seq_agen_step_valid_i && seq_agen_step_ready_o;
  assign read_fire = accept && step_reads;

  // reference points take a memory that neither a write nor a step uses
  assign ref_even = ref_want && !ref_half;
  assign ref_odd = ref_want && ref_half;
  assign ref_grant = ref_half ? !(odd_write || (read_fire && odd_read))
      : !(even_write || (read_fire && even_read));

  always_comb begin
    if (even_write) begin
      even_addr = write_half_addr;
    end else if (read_fire && even_read) begin
      even_addr = seq_agen_step_i.tag.attn ? record_addr : {read_record, read_upper};
    end else begin
      even_addr = ref_addr;
    end
  end

  always_comb begin
    if (odd_write) begin
      odd_addr = write_half_addr;
    end else if (read_fire && odd_read) begin
      odd_addr = seq_agen_step_i.tag.attn ? record_addr : {read_record, !read_upper};
    end else begin
      odd_addr = ref_addr;
    end
  end

  kb_agen_ref u_ref (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cmd_all_clear_i         (cmd_all_clear_i),
      .seq_agen_ref_req_valid_i(seq_agen_ref_req_valid_i),
      .seq_agen_ref_req_i      (seq_agen_ref_req_i),
      .seq_agen_ref_req_ready_o(seq_agen_ref_req_ready_o),
      .ref_rd_want_o           (ref_want),
      .ref_rd_half_o           (ref_half),
      .ref_rd_addr_o           (ref_addr),
      .ref_rd_grant_i          (ref_grant),
      .even_rd_data_i          (even_rd_data),
      .odd_rd_data_i           (odd_rd_data),
      .agen_seq_ref_valid_o    (agen_seq_ref_valid_o),
      .agen_seq_ref_o          (agen_seq_ref_o),
      .agen_seq_ref_ready_i    (agen_seq_ref_ready_i)
  );

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    kb_ram_sp #(
        .Depth(HalfWords),
        .Width(LaneW)
    ) u_even_ram (
        .clk_i(clk_i),
        .req_i  ((even_write && ofs_write_strobe[l]) || (read_fire && even_read)
                 || (ref_even && ref_grant)),
        .we_i(even_write),
        .addr_i(even_addr),
        .wdata_i(ofs_write_data[l*LaneW+:LaneW]),
        .rdata_o(even_rd_data[l*LaneW+:LaneW])
    );

    kb_ram_sp #(
        .Depth(HalfWords),
        .Width(LaneW)
    ) u_odd_ram (
        .clk_i(clk_i),
        .req_i  ((odd_write && ofs_write_strobe[l]) || (read_fire && odd_read)
                 || (ref_odd && ref_grant)),
        .we_i(odd_write),
        .addr_i(odd_addr),
        .wdata_i(ofs_write_data[l*LaneW+:LaneW]),
        .rdata_o(odd_rd_data[l*LaneW+:LaneW])
    );
  end

  // read stage
  always_comb begin
    read_d1.tag = seq_agen_step_i.tag;
    if (seq_agen_step_i.tag.attn) begin
      read_d1.plain = 1'b0;
      read_d1.offsets_odd = seq_agen_attn_i.o_half;
      read_d1.mask_odd = seq_agen_attn_i.o_half;
      read_d1.offset_slot = {seq_agen_attn_i.record[0], 1'b0};
      read_d1.pos_y = FracPosW'(seq_agen_attn_i.base_y);
      read_d1.pos_x = FracPosW'(seq_agen_attn_i.base_x);
    end else begin
      read_d1.plain = !step_reads;
      read_d1.offsets_odd = read_upper && (seq_agen_step_i.tap != LastTap);
      read_d1.mask_odd = !read_upper;
      read_d1.offset_slot = seq_agen_step_i.tap[1:0];
      read_d1.pos_y = FracPosW'($signed({seq_agen_step_i.pos_y, {FracW{1'b0}}}));
      read_d1.pos_x = FracPosW'($signed({seq_agen_step_i.pos_x, {FracW{1'b0}}}));
    end
    read_d1.group = seq_agen_step_i.group;
    read_d1.tap = seq_agen_step_i.tag.attn ? TapW'({seq_agen_attn_i.record[0], 3'b000})
        : seq_agen_step_i.tap;
    read_d1.mask_en = seq_agen_step_i.mask_en;
    read_d1.window_y = seq_agen_step_i.window_y;
    read_d1.window_x = seq_agen_step_i.window_x;
    read_d1.in_h = seq_agen_step_i.in_h;
    read_d1.in_w = seq_agen_step_i.in_w;
    read_d1.half_width = seq_agen_step_i.half_width;
    read_d1.plane = seq_agen_step_i.tag.attn ? PlaneW'(seq_agen_attn_i.spad_base)
        : seq_agen_step_i.plane;
    read_d1.samples_log2 = seq_agen_attn_i.samples_log2;
    read_d1.load_group_odd = seq_agen_attn_i.load_group_odd;
    read_d1.deform = seq_agen_deform_i;
  end

  assign free_q1 = !valid_q1 || free_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      fresh_q1 <= 1'b0;
      fresh_attn_q1 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q1 <= 1'b0;
      fresh_q1 <= 1'b0;
      fresh_attn_q1 <= 1'b0;
    end else begin
      if (free_q1) begin
        valid_q1 <= accept;
      end
      fresh_q1 <= read_fire && !seq_agen_step_i.tag.attn;
      fresh_attn_q1 <= read_fire && seq_agen_step_i.tag.attn;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      read_q1 <= read_d1;
    end
  end

  // The RAM word is valid only in the cycle after the read, so it is kept while the step waits
  // and, for attention, for the odd point of the pair.
  assign even_fresh = fresh_q1 || (fresh_attn_q1 && !read_q1.offsets_odd);
  assign odd_fresh  = fresh_q1 || (fresh_attn_q1 && read_q1.offsets_odd);

  always_ff @(posedge clk_i) begin
    if (even_fresh) begin
      even_word_q1 <= even_rd_data;
    end
    if (odd_fresh) begin
      odd_word_q1 <= odd_rd_data;
    end
  end

  assign even_word = even_fresh ? even_rd_data : even_word_q1;
  assign odd_word = odd_fresh ? odd_rd_data : odd_word_q1;
  assign offsets_word = read_q1.offsets_odd ? odd_word : even_word;
  assign mask_word = read_q1.mask_odd ? odd_word : even_word;

  // position stage: Q10.6 offsets added to the position in 1/64 pixel, none for plain steps
  // and ROI samples
  always_comb begin
    if (read_q1.plain || read_q1.tag.roi) begin
      offset_y = '0;
      offset_x = '0;
    end else begin
      offset_y = offsets_word[TapSlotW*read_q1.offset_slot+:OffsetW];
      offset_x = offsets_word[TapSlotW*read_q1.offset_slot+OffsetW+:OffsetW];
    end
  end

  assign frac_pos_y = read_q1.pos_y + FracPosW'(offset_y);
  assign frac_pos_x = read_q1.pos_x + FracPosW'(offset_x);

  always_comb begin
    position_d2.step = read_q1;
    position_d2.y0 = frac_pos_y[FracPosW-1:FracW];
    position_d2.x0 = frac_pos_x[FracPosW-1:FracW];
    position_d2.frac_y = frac_pos_y[FracW-1:0];
    position_d2.frac_x = frac_pos_x[FracW-1:0];
    position_d2.mask = '0;
    for (int t = 0; t <= int'(LastTap); t++) begin
      if ((read_q1.tap == TapW'(t)) && !read_q1.plain) begin
        position_d2.mask = mask_word[MaskW*(MaskByte+t)+:MaskW];
      end
    end
    // 256 / s^2, which for s = 1 leaves the mask off
    if (read_q1.tag.roi) begin
      position_d2.mask = MaskW'(RoiWeightOne >> {read_q1.samples_log2, 1'b0});
    end
  end

  assign free_q2 = !valid_q2 || free_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q2 <= 1'b0;
    end else if (free_q2) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q2 && valid_q1) begin
      position_q2 <= position_d2;
    end
  end

  // corner stage: image and window tests, weights that can be nonzero
  assign window_y0 = WindowW'($signed(
      position_q2.y0
  )) - WindowW'($signed(
      position_q2.step.window_y
  ));
  assign window_x0 = WindowW'($signed(
      position_q2.x0
  )) - WindowW'($signed(
      position_q2.step.window_x
  ));

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      logic signed [WindowW-1:0] row;
      logic signed [WindowW-1:0] column;
      logic signed [WindowW-1:0] window_row;
      logic signed [WindowW-1:0] window_column;
      row = WindowW'($signed(position_q2.y0)) + WindowW'(d);
      column = WindowW'($signed(position_q2.x0)) + WindowW'(d);
      window_row = window_y0 + WindowW'(d);
      window_column = window_x0 + WindowW'(d);
      row_in_image[d] = (row >= 0) && (row < WindowW'(position_q2.step.in_h))
          && !position_q2.step.plain;
      column_in_image[d] = (column >= 0) && (column < WindowW'(position_q2.step.in_w));
      row_in_window[d] = (window_row >= 0)
          && (window_row < WindowW'(position_q2.step.deform.window_h));
      column_in_window[d] = (window_column >= 0)
          && (window_column < WindowW'(position_q2.step.deform.window_w));
    end
  end

  assign weight_nonzero = {
    (position_q2.frac_x != '0) && (position_q2.frac_y != '0),
    position_q2.frac_y != '0,
    position_q2.frac_x != '0,
    1'b1
  };

  always_comb begin
    corner_d3.step = position_q2.step;
    corner_d3.y0 = position_q2.y0;
    corner_d3.x0 = position_q2.x0;
    corner_d3.frac_y = position_q2.frac_y;
    corner_d3.frac_x = position_q2.frac_x;
    corner_d3.mask = position_q2.mask;
    for (int c = 0; c < Corners; c++) begin
      corner_d3.in_image[c] = row_in_image[c/2] && column_in_image[c%2];
      in_window[c] = row_in_window[c/2] && column_in_window[c%2];
    end
    corner_d3.corner_valid = corner_d3.in_image & weight_nonzero;
    corner_d3.hit = &(~corner_d3.corner_valid | in_window);
    corner_d3.window_row = window_y0[HalfWidthW-1:0];
    corner_d3.window_column = window_x0[HalfWidthW-1:0];
  end

  assign free_q3 = !valid_q3 || free_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q3 <= 1'b0;
    end else if (free_q3) begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q3 && valid_q2) begin
      corner_q3 <= corner_d3;
    end
  end

  // Bank stage: the four corners through the scratchpad mapping. An attention or ROI window
  // holds one group at its own base, which rides in the plane field, with the banks of its
  // load's group parity.
  assign map_group = corner_q3.step.tag.attn ? GroupW'(corner_q3.step.load_group_odd)
      : corner_q3.step.group;
  assign map_plane = corner_q3.step.tag.attn ? '0 : corner_q3.step.plane;
  assign map_base = corner_q3.step.tag.attn ? ActAddrW'(corner_q3.step.plane) : '0;

  always_comb begin
    for (int c = 0; c < Corners; c++) begin
      corner_loc[c] = kb_act_map(
        corner_q3.step.tag.a_buffer,
        corner_q3.window_column + HalfWidthW'(c % 2),
        corner_q3.window_row + HalfWidthW'(c / 2),
        map_group,
        corner_q3.step.half_width,
        map_plane
      );
    end
  end

  // Every attention point is blended with its weight, so none is a pad or an exact pixel.
  always_comb begin
    logic pad;
    pad = (corner_q3.corner_valid == '0) && !corner_q3.step.tag.attn;
    sample_d4 = '0;
    sample_d4.tag = corner_q3.step.tag;
    for (int c = 0; c < Corners; c++) begin
      sample_d4.lane[c].en   = corner_q3.hit && corner_q3.corner_valid[c];
      sample_d4.lane[c].bank = corner_loc[c].bank[1:0];
      sample_d4.lane[c].addr = corner_loc[c].addr + map_base;
    end
    sample_d4.corner_valid = corner_q3.corner_valid;
    sample_d4.frac_y = corner_q3.frac_y;
    sample_d4.frac_x = corner_q3.frac_x;
    sample_d4.mask = corner_q3.mask;
    sample_d4.mask_en = corner_q3.step.mask_en
        || (corner_q3.step.tag.attn && !corner_q3.step.tag.roi);
    sample_d4.integer_pos = (corner_q3.frac_y == '0) && (corner_q3.frac_x == '0)
        && !corner_q3.step.tag.attn;
    sample_d4.pad = pad;
    sample_d4.hit = corner_q3.hit || pad;
  end

  always_comb begin
    line_d4.y0 = corner_q3.y0;
    line_d4.x0 = corner_q3.x0;
    line_d4.group = corner_q3.step.group;
    line_d4.in_image = corner_q3.in_image;
    line_d4.in_base = corner_q3.step.deform.in_base;
    line_d4.row_stride = corner_q3.step.deform.in_row_stride;
    line_d4.group_stride = corner_q3.step.deform.in_group_stride;
  end

  assign free_q4 = !valid_q4 || agen_gather_sample_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q4 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q4 <= 1'b0;
    end else if (free_q4) begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q4 && valid_q3) begin
      sample_q4 <= sample_d4;
      line_q4   <= line_d4;
    end
  end

  assign agen_gather_sample_valid_o = valid_q4;
  assign agen_gather_sample_o = sample_q4;
  assign agen_gather_line_o = line_q4;

  // O release: the last offset read of the buffer's last reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_free_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      o_free_q <= 1'b0;
    end else begin
      o_free_q <= accept && seq_agen_deform_i.o_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_free_half_q <= 1'b0;
    end else if (accept && seq_agen_deform_i.o_done) begin
      o_free_half_q <= seq_agen_attn_i.o_half;
    end
  end

  assign agen_cmd_o_free_half_o = o_free_half_q;

  assign agen_cmd_o_free_o = o_free_q;
  assign deform_busy_o = valid_q1 || valid_q2 || valid_q3 || valid_q4;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  assign unused_signals = ^{
    dma_spad_wr_i.bank,
    dma_spad_wr_i.addr[10:OfsAddrW],
    dma_spad_wr_i.wide,
    dma_spad_wr_i.data[WgtWordW-1:OfsWordW],
    seq_agen_step_i.int4,
    seq_agen_step_i.deform,
    seq_agen_step_i.pad_value,
    seq_agen_attn_i.level,
    seq_agen_attn_i.point,
    window_y0[WindowW-1:HalfWidthW],
    window_x0[WindowW-1:HalfWidthW],
    corner_loc[0].bank[2],
    corner_loc[1].bank[2],
    corner_loc[2].bank[2],
    corner_loc[3].bank[2]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
