module kb_cmd_roi
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cmd_all_clear_i,
    input  logic                            walk_roi_start_i,
    input  kb_resume_t                      walk_roi_resume_i,
    input  logic                            walk_roi_cut_i,
    // the layer's other-mode fields are not read here, nor the weight load's ready
    // verilator lint_off UNUSEDSIGNAL
    input  kb_layer_t                       walk_roi_start_layer_i,
    input  kb_layer_t                       walk_roi_layer_i,
    input  logic          [LoadClasses-1:0] sched_roi_load_ready_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            walk_roi_a_next_i,
    input  logic                            walk_roi_p_next_i,
    input  logic                            walk_roi_c_next_i,
    output logic                            roi_walk_a_toggle_o,
    output logic                            roi_walk_p_toggle_o,
    output logic                            roi_walk_c_toggle_o,
    input  logic                            record_roi_valid_i,
    input  kb_roi_rec_t                     record_roi_i,
    output logic                            roi_record_ready_o,
    output logic          [LoadClasses-1:0] roi_sched_load_valid_o,
    output kb_load_t                        roi_sched_load_o,
    output logic                            roi_sched_compute_valid_o,
    output kb_compute_t                     roi_sched_compute_o,
    input  logic                            sched_roi_compute_ready_i,
    output logic                            roi_sched_post_valid_o,
    output kb_post_t                        roi_sched_post_o,
    input  logic                            sched_roi_post_ready_i,
    output logic                            roi_sched_store_valid_o,
    output kb_cmd_store_t                   roi_sched_store_o,
    input  logic                            sched_roi_store_ready_i,
    output logic                            roi_sched_error_o,
    output logic          [    RoiIdxW-1:0] roi_sched_error_index_o,
    output logic                            roi_walk_cut_o,
    output kb_resume_t                      roi_walk_resume_o,
    output logic                            roi_walk_busy_o
);

  localparam int unsigned ElemBytes = 16;
  localparam int unsigned ParBytes = 256;
  localparam int unsigned RowsW = 6;
  localparam int unsigned LowW = AxiAddrW / 2;
  localparam int unsigned HighW = AxiAddrW - LowW;

  typedef enum logic [4:0] {
    RIdle,
    RRecord,
    REntry,
    RGroup,
    RNextWait,
    RWinProduct,
    RWinBase,
    RWinGroup,
    RWinLoad,
    RPair,
    RPar,
    RCompute,
    RPost,
    RStore,
    RTileLow,
    RTileHigh,
    RNext,
    RGroupLow,
    RGroupHigh,
    RRoiLow,
    RRoiHigh,
    RMark,
    RHalt,
    RCut,
    RSkipLow,
    RSkipHigh
  } state_e;

  typedef logic [AxiAddrW-1:0] addr_t;

  state_e                          state_q;

  // current ROI, its window and its channel group
  logic           [   RoiIdxW-1:0] roi_q;
  logic           [   RoiIdxW-1:0] roi_next;
  logic                            roi_step_low;
  logic                            roi_step_high;
  logic           [           3:0] group_q;
  logic           [      DimW-1:0] cur_x_q;
  logic           [      DimW-1:0] cur_y_q;
  logic           [HalfWidthW-1:0] cur_w_q;
  logic           [HalfWidthW-1:0] cur_h_q;
  logic           [HalfWidthW-1:0] cur_half_width_q;
  logic           [    PlaneW-1:0] cur_plane_q;
  logic           [    PlaneW-1:0] cur_group_base_q;
  logic                            cur_empty_q;
  logic                            cur_whole_q;
  logic           [           7:0] cur_width_bins_q;
  logic                            roi_last;
  logic                            group_last;
  logic                            next_same_roi;
  logic                            next_roi;
  logic                            unit_start;

  // resume target, and whether the next entry loads its own window
  // the reserved bits of a saved position are not read
  // verilator lint_off UNUSEDSIGNAL
  kb_roi_resume_t                  start_resume;
  // verilator lint_on UNUSEDSIGNAL
  kb_roi_resume_t                  resume;
  logic           [   RoiIdxW-1:0] target_q;
  logic                            own_window_q;
  logic                            ahead_held;

  // window loads, one ahead of the COMPUTEs
  logic                            win_ahead_q;
  logic           [ LineAddrW-1:0] win_product_q;
  logic           [ LineAddrW-1:0] win_base_q;
  logic           [      DimW-1:0] win_x_q;
  logic           [      DimW-1:0] win_y_q;
  logic           [HalfWidthW-1:0] win_w_q;
  logic           [HalfWidthW-1:0] win_h_q;
  logic           [HalfWidthW-1:0] win_half_width_q;
  logic           [    PlaneW-1:0] win_plane_q;
  logic                            win_all_q;
  logic                            a_unit_q;

  // output and parameter bases
  addr_t                           roi_out_q;
  addr_t                           group_out_q;
  addr_t                           tile_out_q;
  addr_t                           par_group_q;
  logic                            roi_out_carry_q;
  logic                            group_out_carry_q;
  logic                            tile_out_carry_q;
  logic                            par_group_carry_q;

  // tile of bin rows
  logic           [     RowsW-1:0] rows_left_q;
  logic           [     RowsW-1:0] tile_rows;
  logic                            tile_last;
  logic                            tile_first_q;
  logic                            p_tile_q;

  // handshakes
  logic                            record_taken;
  logic                            win_taken;
  logic                            par_taken;
  logic                            compute_taken;
  logic                            post_taken;
  logic                            store_taken;

  assign record_taken = (state_q == REntry) && sched_roi_compute_ready_i;
  assign win_taken = (state_q == RWinLoad) && sched_roi_load_ready_i[LoadAct];
  assign par_taken = (state_q == RPar) && sched_roi_load_ready_i[LoadPof];
  assign compute_taken = (state_q == RCompute) && sched_roi_compute_ready_i;
  assign post_taken = (state_q == RPost) && sched_roi_post_ready_i;
  assign store_taken = (state_q == RStore) && sched_roi_store_ready_i;

  assign roi_last = (roi_q == walk_roi_layer_i.rois_last);
  assign roi_next = roi_q + 1'b1;
  assign roi_step_low = (state_q == RRoiLow) || (state_q == RSkipLow);
  assign roi_step_high = (state_q == RRoiHigh) || (state_q == RSkipHigh);
  assign start_resume = kb_roi_resume_t'(walk_roi_resume_i);

  // The next ROI's window is not loaded ahead while a cut is pending, because the cut will
  // likely discard it. Its entry then loads it, as the first entry after a start does.
  assign ahead_held = next_roi && walk_roi_cut_i;
  assign group_last = (group_q == walk_roi_layer_i.roi_groups_last);
  assign tile_last = (8'(rows_left_q) <= walk_roi_layer_i.tile_h);
  assign tile_rows = tile_last ? rows_left_q : RowsW'(walk_roi_layer_i.tile_h);

  // A unit is an ROI whose window loads whole or is empty, or one (ROI, group) pair of a
  // larger window. Before the COMPUTEs of a unit the walker emits the window LOAD of the next
  // unit, so that the load waits in its queue for the buffer that the unit before frees.
  assign unit_start = cur_whole_q ? ((group_q == '0) && !cur_empty_q) : 1'b1;
  assign next_same_roi = !cur_whole_q && !group_last;
  assign next_roi = !roi_last && (cur_whole_q ? (group_q == '0) : group_last);

  // ROI outer, channel group, then tiles of tile_h bin rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RIdle;
    end else if (cmd_all_clear_i) begin
      state_q <= RIdle;
    end else begin
      unique case (state_q)
        RIdle: begin
          if (walk_roi_start_i) begin
            state_q <= (start_resume.roi != '0) ? RSkipLow : RRecord;
          end
        end
        RSkipLow:    state_q <= RSkipHigh;
        RSkipHigh:   state_q <= (roi_q != target_q) ? RSkipLow : RRecord;
        RRecord: begin
          if (record_roi_valid_i) begin
            state_q <= record_roi_i.error ? RMark : REntry;
          end
        end
        REntry: begin
          if (record_taken) begin
            if (own_window_q && !record_roi_i.empty) begin
              state_q <= RWinProduct;
            end else begin
              state_q <= RGroup;
            end
          end
        end
        RGroup: begin
          if (next_same_roi) begin
            state_q <= RWinGroup;
          end else if (next_roi && !ahead_held) begin
            state_q <= RNextWait;
          end else begin
            state_q <= RPair;
          end
        end
        RNextWait: begin
          if (record_roi_valid_i) begin
            if (record_roi_i.error || record_roi_i.empty) begin
              state_q <= RPair;
            end else begin
              state_q <= RWinProduct;
            end
          end
        end
        RWinProduct: state_q <= RWinBase;
        RWinBase:    state_q <= RWinLoad;
        RWinGroup:   state_q <= RWinLoad;
        RWinLoad: begin
          if (win_taken) begin
            state_q <= win_ahead_q ? RPair : RGroup;
          end
        end
        RPair:       state_q <= RPar;
        RPar: begin
          if (par_taken) begin
            state_q <= RCompute;
          end
        end
        RCompute: begin
          if (compute_taken) begin
            state_q <= RPost;
          end
        end
        RPost: begin
          if (post_taken) begin
            state_q <= RStore;
          end
        end
        RStore: begin
          if (store_taken) begin
            state_q <= RTileLow;
          end
        end
        RTileLow:    state_q <= RTileHigh;
        RTileHigh:   state_q <= RNext;
        RNext: begin
          if (rows_left_q != '0) begin
            state_q <= RPar;
          end else if (!group_last) begin
            state_q <= RGroupLow;
          end else if (!roi_last) begin
            state_q <= walk_roi_cut_i ? RCut : RRoiLow;
          end else begin
            state_q <= RIdle;
          end
        end
        RGroupLow:   state_q <= RGroupHigh;
        RGroupHigh:  state_q <= RGroup;
        RRoiLow:     state_q <= RRoiHigh;
        RRoiHigh:    state_q <= RRecord;
        RCut:        state_q <= RIdle;
        RMark:       state_q <= RHalt;
        // a failed record stops the layer until the scheduler's clear
        RHalt:       state_q <= RHalt;
        // unreachable, every state above is listed
        // verilator coverage_off
        default:     state_q <= RIdle;
        // verilator coverage_on
      endcase
    end
  end

  // ROI and group indices. A resumed layer steps the ROI and its output base up to the saved ROI
  // while the record fetch reads that ROI's record.
  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      roi_q   <= '0;
      group_q <= '0;
    end else begin
      if (roi_step_low) begin
        roi_q   <= roi_next;
        group_q <= '0;
      end
      if (state_q == RGroupLow) begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      target_q <= start_resume.roi;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      own_window_q <= 1'b1;
    end else if (record_taken) begin
      own_window_q <= 1'b0;
    end else if ((state_q == RGroup) && ahead_held) begin
      own_window_q <= 1'b1;
    end
  end

  // The current ROI's window, taken from the record as its entry leaves. The record itself
  // stays with the fetch unit until then, and the next one is read there while this ROI runs.
  always_ff @(posedge clk_i) begin
    if (record_taken) begin
      cur_x_q          <= record_roi_i.window_x;
      cur_y_q          <= record_roi_i.window_y;
      cur_w_q          <= record_roi_i.window_w;
      cur_h_q          <= record_roi_i.window_h;
      cur_half_width_q <= record_roi_i.half_width;
      cur_plane_q      <= record_roi_i.plane;
      cur_empty_q      <= record_roi_i.empty;
      cur_whole_q      <= record_roi_i.groups_fit || record_roi_i.empty;
      cur_width_bins_q <= record_roi_i.width_bins;
    end
  end

  // scratchpad word base of the group's window within an all-groups load
  always_ff @(posedge clk_i) begin
    if (record_taken) begin
      cur_group_base_q <= '0;
    end else if ((state_q == RGroupLow) && cur_whole_q) begin
      cur_group_base_q <= cur_group_base_q + cur_plane_q;
    end
  end

  // Window LOADs. The first of the layer comes from the current record, every later one is
  // the next unit's: the next group of a large window, stepped by the group stride, or the
  // next record's window, whose row offset is one product per ROI.
  always_ff @(posedge clk_i) begin
    if (state_q == REntry) begin
      win_ahead_q <= 1'b0;
    end else if (state_q == RGroup) begin
      win_ahead_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == REntry) || (state_q == RNextWait)) begin
      win_y_q          <= record_roi_i.window_y;
      win_x_q          <= record_roi_i.window_x;
      win_w_q          <= record_roi_i.window_w;
      win_h_q          <= record_roi_i.window_h;
      win_half_width_q <= record_roi_i.half_width;
      win_plane_q      <= record_roi_i.plane;
      win_all_q        <= record_roi_i.groups_fit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RWinProduct) begin
      win_product_q <= LineAddrW'(win_y_q) * LineAddrW'(walk_roi_layer_i.levels[0].line_row_stride);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RWinBase) begin
      win_base_q <= walk_roi_layer_i.levels[0].line_base + win_product_q + LineAddrW'(win_x_q);
    end else if (state_q == RWinGroup) begin
      win_base_q <= win_base_q + LineAddrW'(walk_roi_layer_i.levels[0].line_group_stride);
    end
  end

  // Consecutive loaded units alternate between the buffers, as their loads did.
  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      a_unit_q <= !walk_roi_a_next_i;
    end else if ((state_q == RPair) && unit_start) begin
      a_unit_q <= !a_unit_q;
    end
  end

  // Output bases: ROI r at out_base + r x roi_stride, group g and the tile's first bin row
  // from there, each a running sum. The parameters of a 32-channel output group serve two
  // channel groups.
  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      roi_out_q <= walk_roi_start_layer_i.out_base;
    end else if (roi_step_low) begin
      {roi_out_carry_q, roi_out_q[LowW-1:0]} <= {1'b0, roi_out_q[LowW-1:0]}
          + {1'b0, walk_roi_layer_i.ofs_pixel_stride[LowW-1:0]};
    end else if (roi_step_high) begin
      roi_out_q[AxiAddrW-1:LowW] <= roi_out_q[AxiAddrW-1:LowW]
          + HighW'(walk_roi_layer_i.ofs_pixel_stride[31:LowW]) + HighW'(roi_out_carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RRecord) begin
      group_out_q <= roi_out_q;
      par_group_q <= walk_roi_layer_i.par_base;
    end else if (state_q == RGroupLow) begin
      {group_out_carry_q, group_out_q[LowW-1:0]} <= {1'b0, group_out_q[LowW-1:0]}
          + {1'b0, walk_roi_layer_i.out_group_stride[LowW-1:0]};
      {par_group_carry_q, par_group_q[LowW-1:0]} <= {1'b0, par_group_q[LowW-1:0]}
          + ((LowW + 1)'(ParBytes) & {(LowW + 1){group_q[0]}});
    end else if (state_q == RGroupHigh) begin
      group_out_q[AxiAddrW-1:LowW] <= group_out_q[AxiAddrW-1:LowW]
          + HighW'(walk_roi_layer_i.out_group_stride[31:LowW]) + HighW'(group_out_carry_q);
      par_group_q[AxiAddrW-1:LowW] <= par_group_q[AxiAddrW-1:LowW] + HighW'(par_group_carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RPair) begin
      tile_out_q <= group_out_q;
    end else if (state_q == RTileLow) begin
      {tile_out_carry_q, tile_out_q[LowW-1:0]} <= {1'b0, tile_out_q[LowW-1:0]}
          + {1'b0, walk_roi_layer_i.out_row_step[LowW-1:0]};
    end else if (state_q == RTileHigh) begin
      tile_out_q[AxiAddrW-1:LowW] <= tile_out_q[AxiAddrW-1:LowW]
          + walk_roi_layer_i.out_row_step[AxiAddrW-1:LowW] + HighW'(tile_out_carry_q);
    end
  end

  // bin rows left in the pair
  always_ff @(posedge clk_i) begin
    if (state_q == RPair) begin
      rows_left_q  <= RowsW'(walk_roi_layer_i.out_h);
      tile_first_q <= 1'b1;
    end else begin
      if (state_q == RTileLow) begin
        rows_left_q <= rows_left_q - tile_rows;
      end
      if (compute_taken) begin
        tile_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_taken) begin
      p_tile_q <= walk_roi_p_next_i;
    end
  end

  assign roi_walk_a_toggle_o = win_taken;
  assign roi_walk_p_toggle_o = par_taken;
  assign roi_walk_c_toggle_o = store_taken;
  assign roi_record_ready_o  = record_taken;

  // window and parameter loads
  always_comb begin
    roi_sched_load_valid_o = '0;
    roi_sched_load_o = '0;
    roi_sched_load_o.box.elem_bytes = 5'(ElemBytes);
    roi_sched_load_o.box.elem_last_bytes = 5'(ElemBytes);
    roi_sched_load_o.box.stride0 = 32'(ElemBytes);
    roi_sched_load_o.box.count1 = 16'd1;
    roi_sched_load_o.box.count2 = 16'd1;
    roi_sched_load_o.box.count3 = 16'd1;
    unique case (state_q)
      RWinLoad: begin
        roi_sched_load_valid_o[LoadAct] = 1'b1;
        roi_sched_load_o = kb_window_load(
          {
            win_base_q, LineAlignW'(0)
          },
          16'(win_w_q),
          16'(win_h_q),
          {
            walk_roi_layer_i.levels[0].line_row_stride, LineAlignW'(0)
          },
          win_all_q ? 16'(walk_roi_layer_i.roi_groups_last) + 16'd1 : 16'd1,
          {
            walk_roi_layer_i.levels[0].line_group_stride, LineAlignW'(0)
          },
          walk_roi_a_next_i,
          win_half_width_q,
          win_plane_q,
          '0
        );
      end
      RPar: begin
        roi_sched_load_valid_o[LoadPof] = 1'b1;
        roi_sched_load_o = kb_par_load(par_group_q, walk_roi_p_next_i);
      end
      default: ;
    endcase
  end

  // The ROI entry, then one COMPUTE per tile. Its map fields are the ROI's window, placed as
  // group g of an all-groups load or as the only group of a group's own load. The last tile
  // of the unit is the last reader of its activation buffer.
  always_comb begin
    roi_sched_compute_valid_o = (state_q == REntry) || (state_q == RCompute);
    if (state_q == REntry) begin
      roi_sched_compute_o = kb_roi_entry(record_roi_i.affine);
    end else begin
      roi_sched_compute_o = '0;
      roi_sched_compute_o.op = OpRoi;
      roi_sched_compute_o.tile_w = 8'(walk_roi_layer_i.out_w);
      roi_sched_compute_o.tile_h = 8'(tile_rows);
      roi_sched_compute_o.blocks = 6'd1;
      roi_sched_compute_o.in_w = walk_roi_layer_i.levels[0].width;
      roi_sched_compute_o.in_h = walk_roi_layer_i.levels[0].height;
      roi_sched_compute_o.window_x = PosW'(cur_x_q);
      roi_sched_compute_o.window_y = PosW'(cur_y_q);
      roi_sched_compute_o.window_w = cur_w_q;
      roi_sched_compute_o.window_h = cur_h_q;
      roi_sched_compute_o.half_width = cur_half_width_q;
      roi_sched_compute_o.plane = cur_group_base_q;
      roi_sched_compute_o.slice_first_group = cur_whole_q ? '0 : GroupW'(group_q);
      roi_sched_compute_o.line_base = walk_roi_layer_i.levels[0].line_base;
      roi_sched_compute_o.line_row_stride = walk_roi_layer_i.levels[0].line_row_stride;
      roi_sched_compute_o.line_group_stride = walk_roi_layer_i.levels[0].line_group_stride;
      roi_sched_compute_o.first_group = GroupW'(group_q);
      roi_sched_compute_o.group_odd = group_q[0];
      roi_sched_compute_o.a_buffer = a_unit_q;
      roi_sched_compute_o.a_unused = cur_empty_q;
      roi_sched_compute_o.a_last = !cur_empty_q && tile_last && (!cur_whole_q || group_last);
      roi_sched_compute_o.c_buffer = walk_roi_c_next_i;
      roi_sched_compute_o.c_first = 1'b1;
      roi_sched_compute_o.c_last = 1'b1;
      roi_sched_compute_o.roi_restart = tile_first_q;
      roi_sched_compute_o.roi_samples_log2 = walk_roi_layer_i.roi_samples_log2;
      roi_sched_compute_o.roi_width_bins = cur_width_bins_q;
    end
  end

  // post-processing and store of the tile's bins x 16 channels, as one depthwise group
  always_comb begin
    roi_sched_post_valid_o = (state_q == RPost);
    roi_sched_post_o = '0;
    roi_sched_post_o.c_buffer = walk_roi_c_next_i;
    roi_sched_post_o.p_buffer = p_tile_q;
    roi_sched_post_o.tile_w = 8'(walk_roi_layer_i.out_w);
    roi_sched_post_o.tile_h = 8'(tile_rows);
    roi_sched_post_o.groups = 2'd1;
    roi_sched_post_o.group_high = group_q[0];
    roi_sched_post_o.last_group_channels = 5'(ElemBytes);
    roi_sched_post_o.pool = PoolNone;
    roi_sched_post_o.relu = walk_roi_layer_i.relu;
    roi_sched_post_o.out_zero_point = walk_roi_layer_i.out_zero_point;
    roi_sched_post_o.clip_min = walk_roi_layer_i.clip_min;
    roi_sched_post_o.clip_max = walk_roi_layer_i.clip_max;
  end

  always_comb begin
    roi_sched_store_valid_o = (state_q == RStore);
    roi_sched_store_o = '0;
    roi_sched_store_o.desc_last = roi_last && group_last && tile_last;
    roi_sched_store_o.store.box.base = tile_out_q;
    roi_sched_store_o.store.box.elem_bytes = 5'(ElemBytes);
    roi_sched_store_o.store.box.elem_last_bytes = 5'(ElemBytes);
    roi_sched_store_o.store.box.group_dim = 2'd2;
    roi_sched_store_o.store.box.count0 = 16'(walk_roi_layer_i.out_w);
    roi_sched_store_o.store.box.stride0 = walk_roi_layer_i.out_pixel_stride;
    roi_sched_store_o.store.box.count1 = 16'(tile_rows);
    roi_sched_store_o.store.box.stride1 = walk_roi_layer_i.out_row_stride;
    roi_sched_store_o.store.box.count2 = 16'd1;
    roi_sched_store_o.store.box.stride2 = walk_roi_layer_i.out_group_stride;
    roi_sched_store_o.store.box.count3 = 16'd1;
  end

  // A failed record ends the layer before its ROI. The scheduler reports it once everything
  // issued before has completed.
  assign roi_sched_error_o = (state_q == RMark);
  assign roi_sched_error_index_o = roi_q;

  // the cut resumes at the next ROI
  always_comb begin
    resume = '0;
    resume.roi = roi_next;
  end

  assign roi_walk_resume_o = kb_resume_t'(resume);

  assign roi_walk_cut_o = (state_q == RCut);
  assign roi_walk_busy_o = (state_q != RIdle);

endmodule
