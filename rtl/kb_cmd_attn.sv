module kb_cmd_attn
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cmd_all_clear_i,
    input  logic                            walk_attn_start_i,
    input  kb_resume_t                      walk_attn_resume_i,
    input  logic                            walk_attn_cut_i,
    // the layer's other-mode fields are not read here, nor the weight load's ready
    // verilator lint_off UNUSEDSIGNAL
    input  kb_layer_t                       walk_attn_start_layer_i,
    input  kb_layer_t                       walk_attn_layer_i,
    input  logic          [LoadClasses-1:0] sched_attn_load_ready_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            walk_attn_a_next_i,
    input  logic                            walk_attn_p_next_i,
    input  logic                            walk_attn_c_next_i,
    output logic                            attn_walk_a_toggle_o,
    output logic                            attn_walk_p_toggle_o,
    output logic                            attn_walk_c_toggle_o,
    output logic                            attn_tile_start_o,
    output logic          [   AxiAddrW-1:0] attn_tile_out_base_o,
    output logic                            attn_tile_size_o,
    output logic                            attn_tile_reach_o,
    output logic                            attn_tile_next_o,
    input  logic          [            7:0] tile_attn_w_i,
    input  logic                            tile_attn_last_x_i,
    input  logic                            tile_attn_last_y_i,
    input  logic          [   AxiAddrW-1:0] tile_attn_out_base_i,
    input  logic                            sched_attn_o_post_queued_i,
    output logic          [LoadClasses-1:0] attn_sched_load_valid_o,
    output kb_load_t                        attn_sched_load_o,
    output logic                            attn_sched_load_first_o,
    output logic                            attn_sched_load_last_o,
    output logic                            attn_sched_compute_valid_o,
    output kb_compute_t                     attn_sched_compute_o,
    input  logic                            sched_attn_compute_ready_i,
    output logic                            attn_sched_post_valid_o,
    output kb_post_t                        attn_sched_post_o,
    input  logic                            sched_attn_post_ready_i,
    output logic                            attn_sched_store_valid_o,
    output kb_cmd_store_t                   attn_sched_store_o,
    input  logic                            sched_attn_store_ready_i,
    output logic                            attn_walk_cut_o,
    output kb_resume_t                      attn_walk_resume_o,
    output logic                            attn_walk_busy_o
);

  localparam int unsigned ElemBytes = 16;
  localparam int unsigned ParBytes = 256;
  localparam int unsigned PointShift = 3;
  localparam int unsigned RefShift = 2;
  localparam int unsigned RecElemW = 12;
  localparam int unsigned LowW = AxiAddrW / 2;
  localparam int unsigned HighW = AxiAddrW - LowW;

  typedef enum logic [4:0] {
    AIdle,
    ALevel,
    AWinSelect,
    AWinLoad,
    AWinLow,
    AWinHigh,
    AGroupLow,
    AGroupHigh,
    AGroupStart,
    ATileSize,
    ATileReach,
    ATileWords,
    ARec,
    ARef,
    APar,
    ACompute,
    APost,
    AStore,
    ATileLow,
    ATileHigh,
    ANext,
    ACut,
    ASkipGroupLow,
    ASkipGroupHigh,
    ASkipSize,
    ASkipReach,
    ASkipNext
  } state_e;

  typedef logic [AxiAddrW-1:0] addr_t;

  state_e                                    state_q;

  // level table and windows
  logic            [         AttnLevelW-1:0] level_q;
  logic            [         AttnLevelW-1:0] win_level_q;
  logic                                      win_first_q;
  logic                                      win_ahead_q;
  logic                                      win_done_q;
  addr_t           [         AttnLevels-1:0] win_base_q;
  logic            [         AttnLevels-1:0] win_carry_q;
  logic            [         AttnLevels-1:0] level_used;
  logic            [         AttnLevels-1:0] live;
  logic            [         AttnLevels-1:0] live_above;
  logic                                      win_last;
  logic                                      win_pending;
  logic                                      a_used;
  logic                                      a_group_q;

  // channel group and head
  logic            [        GroupCountW-1:0] group_q;
  logic            [        GroupCountW-1:0] group_next;
  logic            [        GroupCountW-1:0] group_last_index;
  logic                                      group_last;
  logic                                      group_step_low;
  logic                                      group_step_high;
  logic            [                    1:0] head_sub_q;
  logic                                      head_wrap;
  addr_t                                     rec_head_q;
  addr_t                                     out_group_q;
  addr_t                                     par_group_q;
  logic                                      rec_head_carry_q;
  logic                                      out_group_carry_q;
  logic                                      par_group_carry_q;

  // query tile
  logic                                      tile_first_q;
  logic                                      tile_final;
  logic                                      o_half_q;
  logic                                      p_tile_q;
  logic            [           RecElemW-1:0] rec_elems_q;
  logic            [           RecElemW-1:0] rec_words_q;
  logic            [                    5:0] ref_words_q;
  logic            [                    4:0] ref_last_bytes_q;
  addr_t                                     rec_tile_q;
  addr_t                                     ref_tile_q;
  logic                                      rec_tile_carry_q;
  logic                                      ref_tile_carry_q;
  logic            [RecElemW+PointShift-1:0] rec_step;
  logic            [           7+RefShift:0] ref_step;
  logic                                      tile_step_low;
  logic                                      tile_step_high;
  logic            [           RecStepW-1:0] rec_tile_step;

  // tile position within the group, and the resume target
  logic            [               DimW-1:0] tile_row_q;
  logic            [               DimW-1:0] tile_column_q;
  logic            [               DimW-1:0] tile_row_next;
  logic            [               DimW-1:0] tile_column_next;
  kb_attn_resume_t                           target_q;
  kb_attn_resume_t                           resume;
  logic                                      skip_group;
  logic                                      skip_tile;
  logic                                      skip_done;
  logic                                      cut_take;
  logic                                      cut_group_q;

  // handshakes
  logic                                      level_taken;
  logic                                      win_taken;
  logic                                      rec_taken;
  logic                                      ref_taken;
  logic                                      par_taken;
  logic                                      compute_taken;
  logic                                      post_taken;
  logic                                      store_taken;

  assign level_taken = (state_q == ALevel) && sched_attn_compute_ready_i;
  assign win_taken = (state_q == AWinLoad) && sched_attn_load_ready_i[LoadAct];
  assign rec_taken = (state_q == ARec) && !sched_attn_o_post_queued_i
      && sched_attn_load_ready_i[LoadPof];
  assign ref_taken = (state_q == ARef) && sched_attn_load_ready_i[LoadPof];
  assign par_taken = (state_q == APar) && sched_attn_load_ready_i[LoadPof];
  assign compute_taken = (state_q == ACompute) && sched_attn_compute_ready_i;
  assign post_taken = (state_q == APost) && sched_attn_post_ready_i;
  assign store_taken = (state_q == AStore) && sched_attn_store_ready_i;

  // Live windows of the used levels. Every group has the same windows, so a layer whose
  // windows are all empty names no activation buffer in any COMPUTE.
  assign level_used = AttnLevels'((5'd2 << walk_attn_layer_i.levels_last) - 1'b1);
  assign live = walk_attn_layer_i.level_live & level_used;
  assign live_above = live >> win_level_q >> 1;
  assign win_last = (live_above == '0);
  assign a_used = (live != '0);
  assign win_pending = win_ahead_q && !win_done_q;

  assign group_last_index = {walk_attn_layer_i.og_last, !walk_attn_layer_i.last_og_single};
  assign group_last = (group_q == group_last_index);
  assign head_wrap = (head_sub_q == walk_attn_layer_i.head_groups_last);
  assign tile_final = tile_attn_last_x_i && tile_attn_last_y_i;
  assign group_next = group_q + 1'b1;
  assign group_step_low = (state_q == AGroupLow) || (state_q == ASkipGroupLow);
  assign group_step_high = (state_q == AGroupHigh) || (state_q == ASkipGroupHigh);

  // A resumed layer steps its groups and then its tiles up to the saved one without emitting
  // anything. The tile sequence comes from the shared tile unit, so its tiles are stepped too.
  assign skip_group = (group_q != GroupCountW'(target_q.group));
  assign skip_tile = (target_q.row != '0) || (target_q.column != '0);
  assign tile_row_next = tile_attn_last_x_i ? tile_row_q + 1'b1 : tile_row_q;
  assign tile_column_next = tile_attn_last_x_i ? '0 : tile_column_q + 1'b1;
  assign skip_done = (tile_row_next == target_q.row) && (tile_column_next == target_q.column);

  // A cut is taken only between two query tiles of the layer, so at least one tile has been
  // emitted since the start or resume.
  assign cut_take = walk_attn_cut_i && !(tile_final && group_last);

  // Groups outer, query tiles inner. The level entries lead the layer's COMPUTEs. The windows
  // of group 0 load before its first tile, and those of group g + 1 from the first tile of
  // group g on, into the other activation buffer. A set holds up to four loads against an
  // activation queue of two, and its first load waits for the buffer that group g - 1 frees,
  // so waiting for the queue would hold back the tiles of group g. The next group's loads
  // are therefore offered once between tiles, and the walker waits for them only at the
  // group change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AIdle;
    end else if (cmd_all_clear_i) begin
      state_q <= AIdle;
    end else begin
      unique case (state_q)
        AIdle: begin
          if (walk_attn_start_i) begin
            state_q <= ALevel;
          end
        end
        ALevel: begin
          if (level_taken && (level_q == walk_attn_layer_i.levels_last)) begin
            if (skip_group) begin
              state_q <= ASkipGroupLow;
            end else begin
              state_q <= a_used ? AWinSelect : AGroupStart;
            end
          end
        end
        ASkipGroupLow: state_q <= ASkipGroupHigh;
        ASkipGroupHigh: begin
          if (skip_group) begin
            state_q <= ASkipGroupLow;
          end else begin
            state_q <= a_used ? AWinSelect : AGroupStart;
          end
        end
        AWinSelect: begin
          if (live[win_level_q]) begin
            state_q <= AWinLoad;
          end
        end
        AWinLoad: begin
          if (win_taken) begin
            state_q <= AWinLow;
          end else if (win_ahead_q) begin
            state_q <= ANext;
          end
        end
        AWinLow:       state_q <= AWinHigh;
        AWinHigh: begin
          if (!win_done_q) begin
            state_q <= AWinSelect;
          end else begin
            state_q <= win_ahead_q ? ANext : AGroupStart;
          end
        end
        AGroupLow:     state_q <= AGroupHigh;
        AGroupHigh:    state_q <= AGroupStart;
        AGroupStart:   state_q <= skip_tile ? ASkipSize : ATileSize;
        ASkipSize:     state_q <= ASkipReach;
        ASkipReach:    state_q <= ASkipNext;
        ASkipNext:     state_q <= skip_done ? ATileSize : ASkipSize;
        ATileSize:     state_q <= ATileReach;
        ATileReach:    state_q <= ATileWords;
        ATileWords:    state_q <= ARec;
        ARec: begin
          if (rec_taken) begin
            state_q <= ARef;
          end
        end
        ARef: begin
          if (ref_taken) begin
            state_q <= APar;
          end
        end
        APar: begin
          if (par_taken) begin
            state_q <= ACompute;
          end
        end
        ACompute: begin
          if (compute_taken) begin
            state_q <= APost;
          end
        end
        APost: begin
          if (post_taken) begin
            state_q <= AStore;
          end
        end
        AStore: begin
          if (store_taken) begin
            state_q <= ATileLow;
          end
        end
        ATileLow:      state_q <= ATileHigh;
        // loads ahead are not offered once a cut is pending
        ATileHigh: begin
          if (((tile_first_q && a_used && !group_last) || win_pending) && !cut_take) begin
            state_q <= AWinSelect;
          end else begin
            state_q <= ANext;
          end
        end
        ANext: begin
          if (cut_take) begin
            state_q <= ACut;
          end else if (!tile_final) begin
            state_q <= ATileSize;
          end else if (win_pending) begin
            state_q <= AWinSelect;
          end else if (!group_last) begin
            state_q <= AGroupLow;
          end else begin
            state_q <= AIdle;
          end
        end
        ACut:          state_q <= AIdle;
        // unreachable, every state above is listed
        // verilator coverage_off
        default:       state_q <= AIdle;
        // verilator coverage_on
      endcase
    end
  end

  // level entries and window sets
  always_ff @(posedge clk_i) begin
    if (walk_attn_start_i) begin
      level_q <= '0;
      win_level_q <= '0;
      win_first_q <= 1'b1;
      win_ahead_q <= 1'b0;
      win_done_q <= 1'b0;
    end else begin
      if (level_taken) begin
        level_q <= level_q + 1'b1;
      end
      if ((state_q == AWinSelect) && !live[win_level_q]) begin
        win_level_q <= win_level_q + 1'b1;
      end
      if (win_taken) begin
        win_first_q <= 1'b0;
        win_done_q  <= win_last;
      end
      if ((state_q == AWinHigh) && !win_done_q) begin
        win_level_q <= win_level_q + 1'b1;
      end
      if ((state_q == ATileHigh) && tile_first_q && a_used && !group_last) begin
        win_level_q <= '0;
        win_first_q <= 1'b1;
        win_ahead_q <= 1'b1;
        win_done_q  <= 1'b0;
      end
    end
  end

  // Each level's window base steps by its group stride after its load, the low half and its
  // carry in one state and the high half in the next.
  for (genvar l = 0; l < AttnLevels; l++) begin : g_window
    logic [31:0] group_stride;

    assign group_stride = {walk_attn_layer_i.levels[l].line_group_stride, LineAlignW'(0)};

    always_ff @(posedge clk_i) begin
      if (walk_attn_start_i) begin
        win_base_q[l] <= walk_attn_start_layer_i.level_window_base[l];
      end else if (((state_q == AWinLow) && (win_level_q == AttnLevelW'(l)))
          || (state_q == ASkipGroupLow)) begin
        {win_carry_q[l], win_base_q[l][LowW-1:0]} <= {1'b0, win_base_q[l][LowW-1:0]}
            + {1'b0, group_stride[LowW-1:0]};
      end else if (((state_q == AWinHigh) && (win_level_q == AttnLevelW'(l)))
          || (state_q == ASkipGroupHigh)) begin
        win_base_q[l][AxiAddrW-1:LowW] <= win_base_q[l][AxiAddrW-1:LowW]
            + HighW'(group_stride[31:LowW]) + HighW'(win_carry_q[l]);
      end
    end
  end

  // Group bases: the record array of the group's head, the group's output channels and the
  // parameters of its 32-channel output group. A head spans D / 16 groups.
  always_ff @(posedge clk_i) begin
    if (walk_attn_start_i) begin
      group_q     <= '0;
      head_sub_q  <= '0;
      rec_head_q  <= walk_attn_start_layer_i.ofs_base;
      out_group_q <= walk_attn_start_layer_i.out_base;
      par_group_q <= walk_attn_start_layer_i.par_base;
    end else if (group_step_low) begin
      group_q    <= group_next;
      head_sub_q <= head_wrap ? '0 : head_sub_q + 1'b1;
      if (head_wrap) begin
        {rec_head_carry_q, rec_head_q[LowW-1:0]} <= {1'b0, rec_head_q[LowW-1:0]}
            + {1'b0, walk_attn_layer_i.ofs_pixel_stride[LowW-1:0]};
      end else begin
        rec_head_carry_q <= 1'b0;
      end
      {out_group_carry_q, out_group_q[LowW-1:0]} <= {1'b0, out_group_q[LowW-1:0]}
          + {1'b0, walk_attn_layer_i.out_group_stride[LowW-1:0]};
      {par_group_carry_q, par_group_q[LowW-1:0]} <= {1'b0, par_group_q[LowW-1:0]}
          + ((LowW + 1)'(ParBytes) & {(LowW + 1){group_q[0]}});
    end else if (group_step_high) begin
      if (head_sub_q == '0) begin
        rec_head_q[AxiAddrW-1:LowW] <= rec_head_q[AxiAddrW-1:LowW]
            + HighW'(walk_attn_layer_i.ofs_pixel_stride[31:LowW]) + HighW'(rec_head_carry_q);
      end
      out_group_q[AxiAddrW-1:LowW] <= out_group_q[AxiAddrW-1:LowW]
          + HighW'(walk_attn_layer_i.out_group_stride[31:LowW]) + HighW'(out_group_carry_q);
      par_group_q[AxiAddrW-1:LowW] <= par_group_q[AxiAddrW-1:LowW] + HighW'(par_group_carry_q);
    end
  end

  // The group's windows stay in one activation buffer for all its tiles.
  always_ff @(posedge clk_i) begin
    if (walk_attn_start_i) begin
      a_group_q <= walk_attn_a_next_i;
    end else if ((state_q == AGroupLow) && a_used) begin
      a_group_q <= !a_group_q;
    end
  end

  // Record runs: the tile's first query q0 advances by the tile's width, so the run of head h
  // starts at rec_base + h x head_stride + q0 x L x P x 8 without a multiply by q0. The run
  // length is the only product, of the tile width and L x P, in a state of its own.
  assign rec_step = {rec_elems_q, PointShift'(0)};
  assign ref_step = {tile_attn_w_i, RefShift'(0)};

  always_ff @(posedge clk_i) begin
    if (state_q == ATileReach) begin
      rec_elems_q <= RecElemW'(tile_attn_w_i) * RecElemW'(walk_attn_layer_i.level_points);
    end
    if (state_q == ATileWords) begin
      rec_words_q <= (rec_elems_q >> 1) + RecElemW'(rec_elems_q[0]);
      ref_words_q <= 6'(tile_attn_w_i[7:2]) + 6'(tile_attn_w_i[1:0] != '0);
      ref_last_bytes_q <= (tile_attn_w_i[1:0] == '0) ? 5'(ElemBytes)
          : {1'b0, tile_attn_w_i[1:0], 2'b00};
    end
  end

  // A skipped tile takes its record step from the layer, which holds the products for a full
  // tile and for the last tile of a row.
  assign tile_step_low = (state_q == ATileLow) || (state_q == ASkipReach);
  assign tile_step_high = (state_q == ATileHigh) || (state_q == ASkipNext);
  assign rec_tile_step = (state_q == ASkipReach) ? (tile_attn_last_x_i
      ? walk_attn_layer_i.rec_last_step : walk_attn_layer_i.rec_tile_step) : RecStepW'(rec_step);

  always_ff @(posedge clk_i) begin
    if (state_q == AGroupStart) begin
      rec_tile_q <= rec_head_q;
      ref_tile_q <= walk_attn_layer_i.ofs_wgt_base;
    end else if (tile_step_low) begin
      {rec_tile_carry_q, rec_tile_q[LowW-1:0]} <= {1'b0, rec_tile_q[LowW-1:0]}
          + (LowW + 1)'(rec_tile_step);
      {ref_tile_carry_q, ref_tile_q[LowW-1:0]} <= {1'b0, ref_tile_q[LowW-1:0]}
          + (LowW + 1)'(ref_step);
    end else if (tile_step_high) begin
      rec_tile_q[AxiAddrW-1:LowW] <= rec_tile_q[AxiAddrW-1:LowW] + HighW'(rec_tile_carry_q);
      ref_tile_q[AxiAddrW-1:LowW] <= ref_tile_q[AxiAddrW-1:LowW] + HighW'(ref_tile_carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == AGroupStart) begin
      tile_first_q <= 1'b1;
    end else if (state_q == ATileHigh) begin
      tile_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_taken) begin
      p_tile_q <= walk_attn_p_next_i;
    end
  end

  // tile position, and the target of a resume, which holds for the first group only
  always_ff @(posedge clk_i) begin
    if (state_q == AGroupStart) begin
      tile_row_q    <= '0;
      tile_column_q <= '0;
    end else if (((state_q == ANext) && !tile_final) || (state_q == ASkipNext)) begin
      tile_row_q    <= tile_row_next;
      tile_column_q <= tile_column_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_attn_start_i) begin
      target_q <= kb_attn_resume_t'(walk_attn_resume_i);
    end else if (state_q == AGroupLow) begin
      target_q.row    <= '0;
      target_q.column <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ANext) begin
      cut_group_q <= tile_final;
    end
  end

  // the next unit: the next tile of the group, or the first tile of the next group
  always_comb begin
    resume = '0;
    resume.group = (ResumeW - 2 * DimW)'(cut_group_q ? group_next : group_q);
    resume.row = cut_group_q ? '0 : tile_row_q;
    resume.column = cut_group_q ? '0 : tile_column_q;
  end

  assign attn_walk_cut_o = (state_q == ACut);
  assign attn_walk_resume_o = kb_resume_t'(resume);

  // Tiles alternate between the offset halves, across layers as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_half_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      o_half_q <= 1'b0;
    end else if (state_q == ATileLow) begin
      o_half_q <= !o_half_q;
    end
  end

  assign attn_walk_a_toggle_o = win_taken && win_last;
  assign attn_walk_p_toggle_o = par_taken;
  assign attn_walk_c_toggle_o = store_taken;

  // tile geometry, restarted for every group at the group's output base
  assign attn_tile_start_o = (state_q == AGroupStart);
  assign attn_tile_out_base_o = out_group_q;
  assign attn_tile_size_o = (state_q == ATileSize) || (state_q == ASkipSize);
  assign attn_tile_reach_o = (state_q == ATileReach) || (state_q == ASkipReach);
  assign attn_tile_next_o = ((state_q == ANext) && !tile_final) || (state_q == ASkipNext);

  // window, record, reference-point and parameter loads
  always_comb begin
    attn_sched_load_valid_o = '0;
    attn_sched_load_o = '0;
    attn_sched_load_first_o = 1'b1;
    attn_sched_load_last_o = 1'b1;
    attn_sched_load_o.box.elem_bytes = 5'(ElemBytes);
    attn_sched_load_o.box.elem_last_bytes = 5'(ElemBytes);
    attn_sched_load_o.box.stride0 = 32'(ElemBytes);
    attn_sched_load_o.box.count1 = 16'd1;
    attn_sched_load_o.box.count2 = 16'd1;
    attn_sched_load_o.box.count3 = 16'd1;
    unique case (state_q)
      AWinLoad: begin
        attn_sched_load_valid_o[LoadAct] = 1'b1;
        attn_sched_load_first_o = win_first_q;
        attn_sched_load_last_o = win_last;
        attn_sched_load_o = kb_window_load(
          win_base_q[win_level_q],
          16'(walk_attn_layer_i.levels[win_level_q].window_w),
          16'(walk_attn_layer_i.levels[win_level_q].window_h),
          {
            walk_attn_layer_i.levels[win_level_q].line_row_stride, LineAlignW'(0)
          },
          16'd1,
          '0,
          walk_attn_a_next_i,
          walk_attn_layer_i.levels[win_level_q].half_width,
          '0,
          11'(walk_attn_layer_i.levels[win_level_q].spad_base)
        );
      end
      ARec: begin
        attn_sched_load_valid_o[LoadPof] = !sched_attn_o_post_queued_i;
        attn_sched_load_last_o = 1'b0;
        attn_sched_load_o.box.base = rec_tile_q;
        attn_sched_load_o.box.elem_last_bytes = rec_elems_q[0] ? 5'(ElemBytes / 2) : 5'(ElemBytes);
        attn_sched_load_o.box.count0 = 16'(rec_words_q);
        attn_sched_load_o.map.dst = DstRec;
        attn_sched_load_o.map.buffer = o_half_q;
      end
      ARef: begin
        attn_sched_load_valid_o[LoadPof] = 1'b1;
        attn_sched_load_first_o = 1'b0;
        attn_sched_load_o.box.base = ref_tile_q;
        attn_sched_load_o.box.elem_last_bytes = ref_last_bytes_q;
        attn_sched_load_o.box.count0 = 16'(ref_words_q);
        attn_sched_load_o.map.dst = DstRec;
        attn_sched_load_o.map.buffer = o_half_q;
        attn_sched_load_o.map.word_base = 11'(walk_attn_layer_i.ref_word);
      end
      APar: begin
        attn_sched_load_valid_o[LoadPof] = 1'b1;
        attn_sched_load_o = kb_par_load(par_group_q, walk_attn_p_next_i);
      end
      default: ;
    endcase
  end

  // Level entries, then one COMPUTE per query tile. It reads its offset half and, unless every
  // window is empty, the group's activation buffer, of which the group's last tile is the
  // last reader. As in a depthwise layer, an odd group lands in the upper 16 accumulator
  // channels, which its POST drains with the upper half of the parameters.
  always_comb begin
    attn_sched_compute_valid_o = (state_q == ALevel) || (state_q == ACompute);
    if (state_q == ALevel) begin
      attn_sched_compute_o = kb_level_entry(walk_attn_layer_i.levels[level_q], level_q);
    end else begin
      attn_sched_compute_o = '0;
      attn_sched_compute_o.op = OpAttn;
      attn_sched_compute_o.tile_w = tile_attn_w_i;
      attn_sched_compute_o.tile_h = 8'd1;
      attn_sched_compute_o.blocks = 6'd1;
      attn_sched_compute_o.first_group = GroupW'(group_q);
      attn_sched_compute_o.group_odd = group_q[0];
      attn_sched_compute_o.a_buffer = a_group_q;
      attn_sched_compute_o.a_unused = !a_used;
      attn_sched_compute_o.a_last = a_used && tile_final;
      attn_sched_compute_o.c_buffer = walk_attn_c_next_i;
      attn_sched_compute_o.c_first = 1'b1;
      attn_sched_compute_o.c_last = 1'b1;
      attn_sched_compute_o.o_half = o_half_q;
      attn_sched_compute_o.o_last = 1'b1;
      attn_sched_compute_o.levels_last = walk_attn_layer_i.levels_last;
      attn_sched_compute_o.points_last = walk_attn_layer_i.points_last;
      attn_sched_compute_o.ref_word = walk_attn_layer_i.ref_word;
    end
  end

  // post-processing and store of the tile's queries x 16 channels, as one depthwise group
  always_comb begin
    attn_sched_post_valid_o = (state_q == APost);
    attn_sched_post_o = '0;
    attn_sched_post_o.c_buffer = walk_attn_c_next_i;
    attn_sched_post_o.p_buffer = p_tile_q;
    attn_sched_post_o.tile_w = tile_attn_w_i;
    attn_sched_post_o.tile_h = 8'd1;
    attn_sched_post_o.groups = 2'd1;
    attn_sched_post_o.group_high = group_q[0];
    attn_sched_post_o.last_group_channels = 5'(ElemBytes);
    attn_sched_post_o.pool = PoolNone;
    attn_sched_post_o.relu = walk_attn_layer_i.relu;
    attn_sched_post_o.out_zero_point = walk_attn_layer_i.out_zero_point;
    attn_sched_post_o.clip_min = walk_attn_layer_i.clip_min;
    attn_sched_post_o.clip_max = walk_attn_layer_i.clip_max;
  end

  always_comb begin
    attn_sched_store_valid_o = (state_q == AStore);
    attn_sched_store_o = '0;
    attn_sched_store_o.desc_last = group_last && tile_final;
    attn_sched_store_o.store.box.base = tile_attn_out_base_i;
    attn_sched_store_o.store.box.elem_bytes = 5'(ElemBytes);
    attn_sched_store_o.store.box.elem_last_bytes = 5'(ElemBytes);
    attn_sched_store_o.store.box.group_dim = 2'd2;
    attn_sched_store_o.store.box.count0 = 16'(tile_attn_w_i);
    attn_sched_store_o.store.box.stride0 = walk_attn_layer_i.out_pixel_stride;
    attn_sched_store_o.store.box.count1 = 16'd1;
    attn_sched_store_o.store.box.stride1 = walk_attn_layer_i.out_row_stride;
    attn_sched_store_o.store.box.count2 = 16'd1;
    attn_sched_store_o.store.box.stride2 = walk_attn_layer_i.out_group_stride;
    attn_sched_store_o.store.box.count3 = 16'd1;
  end

  assign attn_walk_busy_o = (state_q != AIdle);

endmodule
