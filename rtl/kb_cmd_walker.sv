module kb_cmd_walker
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cmd_all_clear_i,
    input  logic                            client_walk_enable_i,
    input  logic                            client_walk_cut_i,
    input  kb_resume_t                      client_walk_resume_i,
    output logic                            walk_client_cut_o,
    output kb_resume_t                      walk_client_resume_o,
    input  logic                            decode_walk_valid_i,
    input  kb_layer_t                       decode_walk_layer_i,
    output logic                            walk_decode_ready_o,
    input  logic                            sched_walk_run_i,
    input  logic                            sched_walk_idle_i,
    input  logic                            sched_walk_room_i,
    input  logic                            sched_walk_o_post_queued_i,
    output logic                            walk_sched_start_o,
    output logic                            walk_sched_irq_en_o,
    output logic                            walk_sched_error_o,
    output kb_err_e                         walk_sched_error_code_o,
    output logic                            walk_sched_roi_error_o,
    output logic          [    RoiIdxW-1:0] walk_sched_roi_index_o,
    output logic                            walk_roi_start_o,
    output logic          [    RoiIdxW-1:0] walk_roi_start_index_o,
    input  logic                            roi_walk_valid_i,
    input  kb_roi_rec_t                     roi_walk_rec_i,
    output logic                            walk_roi_ready_o,
    output logic          [LoadClasses-1:0] walk_sched_load_valid_o,
    output kb_load_t                        walk_sched_load_o,
    output logic                            walk_sched_load_first_o,
    output logic                            walk_sched_load_last_o,
    input  logic          [LoadClasses-1:0] sched_walk_load_ready_i,
    output logic                            walk_sched_compute_valid_o,
    output kb_compute_t                     walk_sched_compute_o,
    input  logic                            sched_walk_compute_ready_i,
    output logic                            walk_sched_post_valid_o,
    output kb_post_t                        walk_sched_post_o,
    input  logic                            sched_walk_post_ready_i,
    output logic                            walk_sched_store_valid_o,
    output kb_cmd_store_t                   walk_sched_store_o,
    input  logic                            sched_walk_store_ready_i,
    output logic                            walk_busy_o
);

  localparam int unsigned CoordW = 16;
  localparam int unsigned ParBytes = 256;
  localparam int unsigned BlockShift = 9;
  localparam int unsigned DwBlockShift = 4;
  localparam int unsigned RecordSplitBytes = 116;
  localparam int unsigned LowW = AxiAddrW / 2;
  localparam int unsigned HighW = AxiAddrW - LowW;

  typedef enum logic [4:0] {
    WIdle,
    WTileSize,
    WTileReach,
    WTileWindow,
    WTileBase,
    WUnit,
    WLoadPar,
    WLoadAct,
    WSlice,
    WChunk,
    WLoadWgt,
    WLoadOfs,
    WCompute,
    WPost,
    WStore,
    WNextTile,
    WAttn,
    WRoi,
    WSkipRow,
    WSkipRowHigh,
    WSkipCol,
    WSkipColHigh,
    WCut
  } state_e;

  typedef logic signed [CoordW-1:0] coord_t;

  state_e                           state_q;
  logic                             error_q;
  kb_layer_t                        layer_q;

  // tile geometry
  logic           [            7:0] tile_w;
  logic           [            7:0] tile_h;
  logic                             tile_last_x;
  logic                             tile_last_y;
  coord_t                           origin_x;
  coord_t                           origin_y;
  coord_t                           window_x;
  coord_t                           window_y;
  logic           [           15:0] cols;
  logic           [           15:0] rows;
  logic           [   AxiAddrW-1:0] tile_in_base;
  logic           [   AxiAddrW-1:0] tile_out_base;
  logic           [   AxiAddrW-1:0] tile_ofs_base;

  // phase and unit of output-channel groups
  logic                             phase_ofs_q;
  logic                             deform_phase_q;
  logic                             unit_both_q;
  logic           [        OgW-1:0] og_last_q;
  logic                             window_pending_q;
  logic                             ofs_pending_q;
  logic           [        OgW-1:0] og_q;
  logic                             par_sub_q;
  logic                             sub_q;
  logic           [   AxiAddrW-1:0] store_base_q;
  logic           [   AxiAddrW-1:0] store_next_q;
  logic                             store_next_carry_q;
  logic           [   AxiAddrW-1:0] par_addr_q;
  logic           [   AxiAddrW-1:0] wgt_addr_q;
  logic           [   AxiAddrW-1:0] wgt_step_q;
  logic                             wgt_low_q;
  logic                             wgt_high_q;
  logic                             wgt_carry_q;
  logic                             codebook_pending_q;

  // slice and chunk
  logic           [GroupCountW-1:0] slice_q;
  logic           [GroupCountW-1:0] slice_group_q;
  logic           [   AxiAddrW-1:0] act_base_q;
  logic           [   AxiAddrW-1:0] slice_base_q;
  logic           [   AxiAddrW-1:0] act_next_q;
  logic           [   AxiAddrW-1:0] slice_next_q;
  logic                             act_next_carry_q;
  logic                             slice_next_carry_q;
  logic           [BlockCountW-1:0] blocks_left_q;
  logic           [     ChunkW-1:0] plan_blocks_q;
  logic           [       TapW-1:0] plan_taps_q;
  logic           [ChunkGroupW-1:0] plan_groups_q;
  logic           [GroupCountW-1:0] chunk_group_q;
  logic           [       TapW-1:0] chunk_tap_q;
  logic                             chunk_first_q;
  logic                             chunk_last_q;
  logic           [     ChunkW-1:0] chunk_size_q;
  logic           [DwPositionW-1:0] chunk_position_q;

  // buffer tokens
  logic                             a_next_q;
  logic                             a_cur_q;
  logic                             w_next_q;
  logic                             w_cur_q;
  logic                             p_next_q;
  logic                             p_first_q;
  logic                             c_next_q;

  // derived per step
  logic                             is_dw;
  logic                             multi_slice;
  logic                             unit_pair;
  logic                             unit_both;
  logic                             unit_two;
  logic                             unit_final;
  logic                             unit_done;
  logic                             tile_final_unit;
  logic           [        OgW-1:0] og_post;
  logic                             og_post_final;
  logic                             dw_og_single;
  logic                             dw_slice_final;
  logic                             slice_final;
  logic                             a_release;
  logic                             act_needed;
  kb_chunk_plan_t                   plan;
  logic           [     ChunkW-1:0] chunk_size;
  logic                             chunk_last;
  logic           [         TapW:0] tap_sum;
  logic                             tap_wrap;
  logic           [GroupCountW-1:0] slice_groups;
  logic           [   AxiAddrW-1:0] store_step;
  logic           [            2:0] groups;
  logic           [            1:0] wgt_narrow;
  logic           [            3:0] wgt_shift;
  logic           [DwPositionW-1:0] dw_position;

  // handshakes
  logic                             start;
  logic                             report;
  logic                             par_taken;
  logic                             act_taken;
  logic                             wgt_taken;
  logic                             ofs_taken;
  logic                             compute_taken;
  logic                             codebook_taken;
  logic                             post_taken;
  logic                             store_taken;

  // attention sampling, walked by its own loop
  logic                             attn_start;
  logic                             attn_busy;
  logic                             attn_a_toggle;
  logic                             attn_p_toggle;
  logic                             attn_c_toggle;
  logic                             attn_tile_start;
  logic           [   AxiAddrW-1:0] attn_tile_out_base;
  logic                             attn_tile_size;
  logic                             attn_tile_reach;
  logic                             attn_tile_next;
  logic           [LoadClasses-1:0] attn_load_valid;
  kb_load_t                         attn_load;
  logic                             attn_load_first;
  logic                             attn_load_last;
  logic                             attn_compute_valid;
  kb_compute_t                      attn_compute;
  logic                             attn_post_valid;
  kb_post_t                         attn_post;
  logic                             attn_store_valid;
  kb_cmd_store_t                    attn_store;
  kb_layer_t                        tile_start_layer;

  // ROI alignment, walked by its own loop from the record stream
  logic                             roi_start;
  logic                             roi_busy;
  logic                             roi_a_toggle;
  logic                             roi_p_toggle;
  logic                             roi_c_toggle;
  logic           [LoadClasses-1:0] roi_load_valid;
  kb_load_t                         roi_load;
  logic                             roi_compute_valid;
  kb_compute_t                      roi_compute;
  logic                             roi_post_valid;
  kb_post_t                         roi_post;
  logic                             roi_store_valid;
  kb_cmd_store_t                    roi_store;

  // tile-mode instructions
  logic           [LoadClasses-1:0] tile_load_valid;
  kb_load_t                         tile_load;
  logic                             tile_compute_valid;
  kb_compute_t                      tile_compute;
  logic                             tile_post_valid;
  kb_post_t                         tile_post;
  logic                             tile_store_valid;
  kb_cmd_store_t                    tile_store;

  // cut and resume
  kb_resume_t                       tile_cut_position;
  logic                             tile_row_behind;
  logic                             tile_col_behind;
  logic                             attn_cut;
  kb_resume_t                       attn_resume;
  logic                             roi_cut;
  kb_resume_t                       roi_resume;

  // An attention layer restarts the tiles of every channel group at the group's output base.
  always_comb begin
    tile_start_layer = decode_walk_layer_i;
    if (attn_tile_start) begin
      tile_start_layer = layer_q;
      tile_start_layer.out_base = attn_tile_out_base;
    end
  end

  kb_cmd_tile u_tile (
      .clk_i        (clk_i),
      .start_i      (start || attn_tile_start),
      .start_layer_i(tile_start_layer),
      .layer_i      (layer_q),
      .size_i       ((state_q == WTileSize) || attn_tile_size),
      .reach_i      ((state_q == WTileReach) || attn_tile_reach),
      .window_i     (state_q == WTileWindow),
      .base_i       (state_q == WTileBase),
      .unit_i       (state_q == WUnit),
      .next_i       ((state_q == WNextTile) || attn_tile_next),
      .resume_i     (client_walk_resume_i),
      .skip_row_i   ((state_q == WSkipRow) && tile_row_behind),
      .skip_base_i  ((state_q == WSkipRow) && !tile_row_behind),
      .skip_col_i   ((state_q == WSkipCol) && tile_col_behind),
      .skip_high_i  ((state_q == WSkipRowHigh) || (state_q == WSkipColHigh)),
      .row_behind_o (tile_row_behind),
      .col_behind_o (tile_col_behind),
      .position_o   (tile_cut_position),
      .tile_w_o     (tile_w),
      .tile_h_o     (tile_h),
      .last_x_o     (tile_last_x),
      .last_y_o     (tile_last_y),
      .origin_x_o   (origin_x),
      .origin_y_o   (origin_y),
      .window_x_o   (window_x),
      .window_y_o   (window_y),
      .cols_o       (cols),
      .rows_o       (rows),
      .in_base_o    (tile_in_base),
      .out_base_o   (tile_out_base),
      .ofs_base_o   (tile_ofs_base)
  );

  // Output-channel groups run in units. A unit is one group, two groups drained together by
  // one offset-mode POST (c_both), or a deformable pair that interleaves two groups in one
  // chunk stream and posts them one after the other. The groups of a c_both unit always take
  // C0 and P0, then C1 and P1, so that the POST needs no buffer names of its own.
  assign is_dw = (layer_q.op == OpDwConv);
  assign multi_slice = (layer_q.slice_last != '0);
  assign groups = 3'd1 << layer_q.groups_log2;
  assign unit_both = unit_both_q;
  assign unit_pair = deform_phase_q && (og_q != og_last_q);
  assign unit_two = unit_both || unit_pair;
  assign unit_final = ((og_q + OgW'(unit_two)) == og_last_q);
  assign tile_final_unit = unit_final && !phase_ofs_q && (!unit_both || sub_q);
  assign og_post = og_q + OgW'(unit_pair && sub_q);
  assign og_post_final = (og_post == og_last_q);
  assign act_needed = is_dw || multi_slice || window_pending_q;

  // A depthwise output-channel group reads only its own two input groups, so every group
  // loads its own window, as one slice or as one slice per input group.
  assign dw_og_single = og_post_final && layer_q.last_og_single;
  assign dw_slice_final = dw_og_single || (layer_q.slice_groups != GroupCountW'(1)) || slice_q[0];
  assign slice_final = is_dw ? dw_slice_final : (slice_q == layer_q.slice_last);
  assign a_release = chunk_last_q && (is_dw || multi_slice || tile_final_unit);

  always_comb begin
    if (is_dw) begin
      plan = dw_og_single ? layer_q.last_plan : layer_q.full_plan;
      slice_groups = dw_og_single ? layer_q.last_slice_groups : layer_q.slice_groups;
    end else if (unit_pair) begin
      plan = slice_final ? layer_q.pair_last_plan : layer_q.pair_full_plan;
      slice_groups = slice_final ? layer_q.last_slice_groups : layer_q.slice_groups;
    end else begin
      plan = slice_final ? layer_q.last_plan : layer_q.full_plan;
      slice_groups = slice_final ? layer_q.last_slice_groups : layer_q.slice_groups;
    end
  end

  assign store_step = layer_q.out_offsets ? AxiAddrW'(RecordSplitBytes)
      : AxiAddrW'({layer_q.out_group_stride, 1'b0});

  // chunk split
  assign chunk_last = (blocks_left_q <= BlockCountW'(plan_blocks_q));
  assign chunk_size = chunk_last ? ChunkW'(blocks_left_q) : plan_blocks_q;
  assign tap_sum = {1'b0, chunk_tap_q} + {1'b0, plan_taps_q};
  assign tap_wrap = (tap_sum >= {1'b0, layer_q.taps});

  // layer start, or its decode error once every earlier layer has completed
  assign report = (state_q == WIdle) && !error_q && decode_walk_valid_i && sched_walk_run_i
      && client_walk_enable_i && sched_walk_idle_i && (decode_walk_layer_i.error != ErrNone);
  assign start = (state_q == WIdle) && !error_q && decode_walk_valid_i && sched_walk_run_i
      && client_walk_enable_i && (decode_walk_layer_i.error == ErrNone) && sched_walk_room_i
      && (sched_walk_idle_i || !decode_walk_layer_i.fence);

  assign attn_start = start && decode_walk_layer_i.attn;

  kb_cmd_attn u_attn (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .walk_attn_start_i         (attn_start),
      .walk_attn_start_layer_i   (decode_walk_layer_i),
      .walk_attn_cut_i           (client_walk_cut_i),
      .walk_attn_resume_i        (client_walk_resume_i),
      .attn_walk_cut_o           (attn_cut),
      .attn_walk_resume_o        (attn_resume),
      .walk_attn_layer_i         (layer_q),
      .walk_attn_a_next_i        (a_next_q),
      .walk_attn_p_next_i        (p_next_q),
      .walk_attn_c_next_i        (c_next_q),
      .attn_walk_a_toggle_o      (attn_a_toggle),
      .attn_walk_p_toggle_o      (attn_p_toggle),
      .attn_walk_c_toggle_o      (attn_c_toggle),
      .attn_tile_start_o         (attn_tile_start),
      .attn_tile_out_base_o      (attn_tile_out_base),
      .attn_tile_size_o          (attn_tile_size),
      .attn_tile_reach_o         (attn_tile_reach),
      .attn_tile_next_o          (attn_tile_next),
      .tile_attn_w_i             (tile_w),
      .tile_attn_last_x_i        (tile_last_x),
      .tile_attn_last_y_i        (tile_last_y),
      .tile_attn_out_base_i      (tile_out_base),
      .sched_attn_o_post_queued_i(sched_walk_o_post_queued_i),
      .attn_sched_load_valid_o   (attn_load_valid),
      .attn_sched_load_o         (attn_load),
      .attn_sched_load_first_o   (attn_load_first),
      .attn_sched_load_last_o    (attn_load_last),
      .sched_attn_load_ready_i   (sched_walk_load_ready_i),
      .attn_sched_compute_valid_o(attn_compute_valid),
      .attn_sched_compute_o      (attn_compute),
      .sched_attn_compute_ready_i(sched_walk_compute_ready_i),
      .attn_sched_post_valid_o   (attn_post_valid),
      .attn_sched_post_o         (attn_post),
      .sched_attn_post_ready_i   (sched_walk_post_ready_i),
      .attn_sched_store_valid_o  (attn_store_valid),
      .attn_sched_store_o        (attn_store),
      .sched_attn_store_ready_i  (sched_walk_store_ready_i),
      .attn_walk_busy_o          (attn_busy)
  );

  assign roi_start = start && decode_walk_layer_i.roi;

  kb_cmd_roi u_roi (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cmd_all_clear_i          (cmd_all_clear_i),
      .walk_roi_start_i         (roi_start),
      .walk_roi_start_layer_i   (decode_walk_layer_i),
      .walk_roi_cut_i           (client_walk_cut_i),
      .walk_roi_resume_i        (client_walk_resume_i),
      .roi_walk_cut_o           (roi_cut),
      .roi_walk_resume_o        (roi_resume),
      .walk_roi_layer_i         (layer_q),
      .sched_roi_load_ready_i   (sched_walk_load_ready_i),
      .walk_roi_a_next_i        (a_next_q),
      .walk_roi_p_next_i        (p_next_q),
      .walk_roi_c_next_i        (c_next_q),
      .roi_walk_a_toggle_o      (roi_a_toggle),
      .roi_walk_p_toggle_o      (roi_p_toggle),
      .roi_walk_c_toggle_o      (roi_c_toggle),
      .record_roi_valid_i       (roi_walk_valid_i),
      .record_roi_i             (roi_walk_rec_i),
      .roi_record_ready_o       (walk_roi_ready_o),
      .roi_sched_load_valid_o   (roi_load_valid),
      .roi_sched_load_o         (roi_load),
      .roi_sched_compute_valid_o(roi_compute_valid),
      .roi_sched_compute_o      (roi_compute),
      .sched_roi_compute_ready_i(sched_walk_compute_ready_i),
      .roi_sched_post_valid_o   (roi_post_valid),
      .roi_sched_post_o         (roi_post),
      .sched_roi_post_ready_i   (sched_walk_post_ready_i),
      .roi_sched_store_valid_o  (roi_store_valid),
      .roi_sched_store_o        (roi_store),
      .sched_roi_store_ready_i  (sched_walk_store_ready_i),
      .roi_sched_error_o        (walk_sched_roi_error_o),
      .roi_sched_error_index_o  (walk_sched_roi_index_o),
      .roi_walk_busy_o          (roi_busy)
  );

  // The ROI loop keeps its next ROI in the low bits of its resume position.
  assign walk_roi_start_o = roi_start;
  assign walk_roi_start_index_o = client_walk_resume_i[RoiIdxW-1:0];

  // A sub-walker pulses its cut in its last busy cycle, and the walker leaves its state with it,
  // so the walker is idle from the next cycle in every mode.
  always_comb begin
    unique case (state_q)
      WAttn: begin
        walk_client_cut_o    = attn_cut;
        walk_client_resume_o = attn_resume;
      end
      WRoi: begin
        walk_client_cut_o    = roi_cut;
        walk_client_resume_o = roi_resume;
      end
      default: begin
        walk_client_cut_o    = (state_q == WCut);
        walk_client_resume_o = tile_cut_position;
      end
    endcase
  end

  assign walk_decode_ready_o = start;
  assign walk_sched_start_o = start;
  assign walk_sched_irq_en_o = decode_walk_layer_i.irq_en;
  assign walk_sched_error_o = report;
  assign walk_sched_error_code_o = decode_walk_layer_i.error;

  assign par_taken = (state_q == WLoadPar) && sched_walk_load_ready_i[LoadPof];
  assign act_taken = (state_q == WLoadAct) && sched_walk_load_ready_i[LoadAct];
  assign wgt_taken = (state_q == WLoadWgt) && sched_walk_load_ready_i[LoadWgt];
  assign ofs_taken = (state_q == WLoadOfs) && sched_walk_load_ready_i[LoadPof];
  assign compute_taken = (state_q == WCompute) && sched_walk_compute_ready_i && !codebook_pending_q;
  assign codebook_taken = (state_q == WCompute) && sched_walk_compute_ready_i && codebook_pending_q;
  assign post_taken = (state_q == WPost) && sched_walk_post_ready_i;
  assign store_taken = (state_q == WStore) && sched_walk_store_ready_i;
  assign unit_done = (post_taken && phase_ofs_q) || (store_taken && !(unit_pair && !sub_q));

  // loop nest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WIdle;
      error_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      state_q <= WIdle;
      error_q <= 1'b0;
    end else begin
      unique case (state_q)
        WIdle: begin
          if (report) begin
            error_q <= 1'b1;
          end else if (attn_start) begin
            state_q <= WAttn;
          end else if (roi_start) begin
            state_q <= WRoi;
          end else if (start && (client_walk_resume_i != '0)) begin
            state_q <= WSkipRow;
          end else if (start) begin
            state_q <= WTileSize;
          end
        end
        WAttn: begin
          if (!attn_busy || attn_cut) begin
            state_q <= WIdle;
          end
        end
        WRoi: begin
          if (!roi_busy || roi_cut) begin
            state_q <= WIdle;
          end
        end
        // A resumed layer steps the tile's running sums row by row and then tile by tile to
        // the saved tile, each step in two halves, so that no origin or base is multiplied.
        WSkipRow:     state_q <= tile_row_behind ? WSkipRowHigh : WSkipCol;
        WSkipRowHigh: state_q <= WSkipRow;
        WSkipCol:     state_q <= tile_col_behind ? WSkipColHigh : WTileSize;
        WSkipColHigh: state_q <= WSkipCol;
        WTileSize:    state_q <= WTileReach;
        WTileReach:   state_q <= WTileWindow;
        WTileWindow:  state_q <= WTileBase;
        WTileBase:    state_q <= WUnit;
        WUnit:        state_q <= WLoadPar;
        WLoadPar: begin
          if (par_taken && (!unit_two || par_sub_q)) begin
            state_q <= act_needed ? WLoadAct : WSlice;
          end
        end
        WLoadAct: begin
          if (act_taken) begin
            state_q <= WSlice;
          end
        end
        WSlice:       state_q <= WChunk;
        WChunk:       state_q <= WLoadWgt;
        WLoadWgt: begin
          if (wgt_taken) begin
            state_q <= ofs_pending_q ? WLoadOfs : WCompute;
          end
        end
        WLoadOfs: begin
          if (ofs_taken) begin
            state_q <= WCompute;
          end
        end
        WCompute: begin
          if (compute_taken) begin
            if (!chunk_last_q) begin
              state_q <= WChunk;
            end else if (!slice_final) begin
              state_q <= WLoadAct;
            end else if (unit_both && !sub_q) begin
              state_q <= multi_slice ? WLoadAct : WSlice;
            end else begin
              state_q <= WPost;
            end
          end
        end
        WPost: begin
          if (post_taken) begin
            state_q <= phase_ofs_q ? WUnit : WStore;
          end
        end
        WStore: begin
          if (store_taken) begin
            state_q <= !unit_done ? WPost : (unit_final ? WNextTile : WUnit);
          end
        end
        WNextTile: begin
          if (tile_last_x && tile_last_y) begin
            state_q <= WIdle;
          end else if (client_walk_cut_i) begin
            state_q <= WCut;
          end else begin
            state_q <= WTileSize;
          end
        end
        WCut:         state_q <= WIdle;
        // unreachable, every state above is listed
        // verilator coverage_off
        default:      state_q <= WIdle;
        // verilator coverage_on
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      layer_q <= decode_walk_layer_i;
    end
  end

  // A codebook layer sends its table through the COMPUTE queue in place of its first COMPUTE,
  // which follows in the next handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codebook_pending_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      codebook_pending_q <= 1'b0;
    end else if (start) begin
      codebook_pending_q <= (decode_walk_layer_i.codebook != CodebookPlain);
    end else if (codebook_taken) begin
      codebook_pending_q <= 1'b0;
    end
  end

  // Codebook blocks are 512 bytes shifted right by the index width code, 256 or 128, and so
  // are depthwise elements. The offset convolution keeps plain INT8 blocks.
  assign wgt_narrow = phase_ofs_q ? 2'(CodebookPlain) : 2'(layer_q.codebook);
  assign wgt_shift  = 4'(is_dw ? DwBlockShift : BlockShift) - 4'(wgt_narrow);

  // A depthwise chunk loads the whole 16-byte units that hold its E-byte elements, so the bank
  // mirrors memory in 32-byte windows and the chunk's first element, at address A, is element
  // A[4:0] / E of its word.
  always_comb begin
    unique case (wgt_narrow)
      2'(CodebookIndex4): dw_position = {1'b0, wgt_addr_q[DwBlockShift-:2]};
      2'(CodebookIndex2): dw_position = wgt_addr_q[DwBlockShift-:3];
      default:            dw_position = {2'b0, wgt_addr_q[DwBlockShift]};
    endcase
  end

  // Phases of a tile: a fused deformable tile first runs its offset convolution, whose
  // weights and parameters have their own bases, and then the deformable convolution. The
  // phase's last group and unit kind are registered with the phase, because the phase flag
  // fans out to most of the unit and chunk logic.
  always_ff @(posedge clk_i) begin
    if (state_q == WTileWindow) begin
      phase_ofs_q <= layer_q.deform && !layer_q.ofs_mem;
      deform_phase_q <= layer_q.deform && layer_q.ofs_mem;
      unit_both_q <= ((layer_q.deform && !layer_q.ofs_mem) || layer_q.out_offsets)
          && (layer_q.groups_log2 != '0);
      og_last_q <= (layer_q.deform && !layer_q.ofs_mem) ? OgW'(groups - 1'b1) : layer_q.og_last;
      window_pending_q <= 1'b1;
      ofs_pending_q <= layer_q.ofs_mem;
      og_q <= '0;
      par_addr_q <= (layer_q.deform && !layer_q.ofs_mem) ? layer_q.ofs_par_base : layer_q.par_base;
      wgt_addr_q <= (layer_q.deform && !layer_q.ofs_mem) ? layer_q.ofs_wgt_base : layer_q.wgt_base;
    end else begin
      if (act_taken) begin
        window_pending_q <= 1'b0;
      end
      if (ofs_taken) begin
        ofs_pending_q <= 1'b0;
      end
      if (par_taken) begin
        par_addr_q <= par_addr_q + AxiAddrW'(ParBytes);
      end
      if (wgt_low_q) begin
        {wgt_carry_q, wgt_addr_q[LowW-1:0]} <= {1'b0, wgt_addr_q[LowW-1:0]}
            + {1'b0, wgt_step_q[LowW-1:0]};
      end
      if (wgt_high_q) begin
        wgt_addr_q[AxiAddrW-1:LowW] <= wgt_addr_q[AxiAddrW-1:LowW]
            + wgt_step_q[AxiAddrW-1:LowW] + HighW'(wgt_carry_q);
      end
      if (unit_done && unit_final && phase_ofs_q) begin
        phase_ofs_q    <= 1'b0;
        deform_phase_q <= layer_q.deform;
        unit_both_q    <= layer_q.out_offsets && (layer_q.groups_log2 != '0);
        og_last_q      <= layer_q.og_last;
        og_q           <= '0;
        par_addr_q     <= layer_q.par_base;
        wgt_addr_q     <= layer_q.wgt_base;
      end else if (unit_done) begin
        og_q <= og_q + OgW'(unit_two) + 1'b1;
      end
    end
  end

  // The weight address steps after a weight load and after a pair, the pair's second group
  // having taken its blocks beside the first group's. The step is registered and added one
  // half per cycle in the two cycles that follow, which ends before the next weight load.
  always_ff @(posedge clk_i) begin
    if (wgt_taken) begin
      wgt_step_q <= AxiAddrW'(chunk_size_q) << wgt_shift;
    end else if (unit_done && unit_pair) begin
      wgt_step_q <= layer_q.og_wgt_stride;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wgt_low_q  <= 1'b0;
      wgt_high_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      wgt_low_q  <= 1'b0;
      wgt_high_q <= 1'b0;
    end else begin
      wgt_low_q  <= wgt_taken || (unit_done && unit_pair);
      wgt_high_q <= wgt_low_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WUnit) begin
      par_sub_q <= 1'b0;
      sub_q     <= 1'b0;
    end else begin
      if (par_taken) begin
        par_sub_q <= 1'b1;
      end
      if ((compute_taken && chunk_last_q && slice_final && unit_both) || (store_taken && unit_pair))
          begin
        sub_q <= 1'b1;
      end
    end
  end

  // The next store base is added while the POST is out, so that the full-width add does not
  // sit behind the store handshake. Every STORE follows its POST by at least one cycle, which
  // is too short for two halves in turn, so both halves are added at once and the low half's
  // carry is added to the high half when the store is taken.
  always_ff @(posedge clk_i) begin
    if (state_q == WPost) begin
      {store_next_carry_q, store_next_q[LowW-1:0]} <= {1'b0, store_base_q[LowW-1:0]}
          + {1'b0, store_step[LowW-1:0]};
      store_next_q[AxiAddrW-1:LowW] <= store_base_q[AxiAddrW-1:LowW] + store_step[AxiAddrW-1:LowW];
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == WUnit) && (og_q == '0)) begin
      store_base_q <= tile_out_base;
    end else if (store_taken) begin
      store_base_q[LowW-1:0] <= store_next_q[LowW-1:0];
      store_base_q[AxiAddrW-1:LowW] <= store_next_q[AxiAddrW-1:LowW] + HighW'(store_next_carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wgt_taken) begin
      chunk_position_q <= is_dw ? dw_position : '0;
    end
  end

  // slices of each output-channel group
  always_ff @(posedge clk_i) begin
    if ((par_taken && (!unit_two || par_sub_q))
        || (compute_taken && chunk_last_q && slice_final && unit_both && !sub_q)) begin
      slice_q       <= '0;
      slice_group_q <= '0;
      slice_base_q  <= layer_q.in_base;
      if (!is_dw || (og_q == '0)) begin
        act_base_q <= tile_in_base;
      end
    end else if (compute_taken && chunk_last_q && (is_dw || !slice_final)) begin
      slice_q       <= slice_q + 1'b1;
      slice_group_q <= slice_group_q + layer_q.slice_groups;
      slice_base_q  <= slice_next_q;
      act_base_q    <= act_next_q;
    end
  end

  // Both slice bases are stepped while the chunk is planned, because every COMPUTE follows a
  // chunk step and the full-width add would otherwise sit behind the COMPUTE handshake. The
  // low halves and their carries are added in the chunk state and the high halves while the
  // weights load, which repeats the same sum until the load is taken.
  always_ff @(posedge clk_i) begin
    if (state_q == WChunk) begin
      {slice_next_carry_q, slice_next_q[LowW-1:0]} <= {1'b0, slice_base_q[LowW-1:0]}
          + {1'b0, layer_q.slice_step[LowW-1:0]};
      {act_next_carry_q, act_next_q[LowW-1:0]} <= {1'b0, act_base_q[LowW-1:0]}
          + {1'b0, layer_q.slice_step[LowW-1:0]};
    end else if (state_q == WLoadWgt) begin
      slice_next_q[AxiAddrW-1:LowW] <= slice_base_q[AxiAddrW-1:LowW]
          + layer_q.slice_step[AxiAddrW-1:LowW] + HighW'(slice_next_carry_q);
      act_next_q[AxiAddrW-1:LowW] <= act_base_q[AxiAddrW-1:LowW]
          + layer_q.slice_step[AxiAddrW-1:LowW] + HighW'(act_next_carry_q);
    end
  end

  // Chunks of each slice. The plan is registered when the slice starts, because its choice
  // runs through the unit and slice state and would otherwise sit in front of every chunk add.
  always_ff @(posedge clk_i) begin
    if (state_q == WSlice) begin
      blocks_left_q <= plan.blocks;
      plan_blocks_q <= plan.chunk_blocks;
      plan_taps_q   <= plan.chunk_taps;
      plan_groups_q <= plan.chunk_groups;
      chunk_first_q <= 1'b1;
      chunk_group_q <= '0;
      chunk_tap_q   <= '0;
    end else if (state_q == WChunk) begin
      chunk_size_q  <= chunk_size;
      chunk_last_q  <= chunk_last;
      blocks_left_q <= blocks_left_q - BlockCountW'(chunk_size);
    end else if (compute_taken) begin
      chunk_first_q <= 1'b0;
      chunk_tap_q <= tap_wrap ? TapW'(tap_sum - {1'b0, layer_q.taps}) : TapW'(tap_sum);
      chunk_group_q <= chunk_group_q + GroupCountW'(plan_groups_q)
          + (tap_wrap ? (layer_q.int4 ? GroupCountW'(2) : GroupCountW'(1)) : '0);
    end
  end

  // buffer alternation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_next_q  <= 1'b0;
      a_cur_q   <= 1'b0;
      w_next_q  <= 1'b0;
      w_cur_q   <= 1'b0;
      p_next_q  <= 1'b0;
      p_first_q <= 1'b0;
      c_next_q  <= 1'b0;
    end else if (cmd_all_clear_i) begin
      a_next_q  <= 1'b0;
      a_cur_q   <= 1'b0;
      w_next_q  <= 1'b0;
      w_cur_q   <= 1'b0;
      p_next_q  <= 1'b0;
      p_first_q <= 1'b0;
      c_next_q  <= 1'b0;
    end else begin
      if (act_taken) begin
        a_cur_q  <= a_next_q;
        a_next_q <= !a_next_q;
      end
      if (attn_a_toggle || roi_a_toggle) begin
        a_next_q <= !a_next_q;
      end
      if (wgt_taken) begin
        w_cur_q  <= w_next_q;
        w_next_q <= !w_next_q;
      end
      if (par_taken || attn_p_toggle || roi_p_toggle) begin
        p_next_q <= !p_next_q;
      end
      if (par_taken && !par_sub_q) begin
        p_first_q <= p_next_q;
      end
      if ((unit_done && !unit_two) || attn_c_toggle || roi_c_toggle) begin
        c_next_q <= !c_next_q;
      end
    end
  end

  kb_cmd_walk_emit u_emit (
      .layer_i           (layer_q),
      .origin_x_i        (origin_x),
      .origin_y_i        (origin_y),
      .window_x_i        (window_x),
      .window_y_i        (window_y),
      .cols_i            (cols),
      .rows_i            (rows),
      .slice_base_i      (slice_base_q),
      .load_par_i        (state_q == WLoadPar),
      .load_act_i        (state_q == WLoadAct),
      .load_wgt_i        (state_q == WLoadWgt),
      .load_ofs_i        (state_q == WLoadOfs),
      .compute_i         (state_q == WCompute),
      .post_i            (state_q == WPost),
      .store_i           (state_q == WStore),
      .tile_w_i          (tile_w),
      .tile_h_i          (tile_h),
      .last_x_i          (tile_last_x),
      .last_y_i          (tile_last_y),
      .ofs_base_i        (tile_ofs_base),
      .phase_ofs_i       (phase_ofs_q),
      .deform_phase_i    (deform_phase_q),
      .unit_both_i       (unit_both),
      .unit_pair_i       (unit_pair),
      .unit_final_i      (unit_final),
      .tile_final_unit_i (tile_final_unit),
      .og_i              (og_q),
      .og_index_i        (og_post[1:0]),
      .og_post_final_i   (og_post_final),
      .sub_i             (sub_q),
      .par_sub_i         (par_sub_q),
      .par_addr_i        (par_addr_q),
      .act_base_i        (act_base_q),
      .slice_i           (slice_q),
      .slice_final_i     (slice_final),
      .slice_groups_i    (slice_groups),
      .slice_group_i     (GroupW'(slice_group_q)),
      .wgt_addr_i        (wgt_addr_q),
      .wgt_narrow_i      (wgt_narrow),
      .wgt_shift_i       (wgt_shift),
      .codebook_pending_i(codebook_pending_q),
      .chunk_size_i      (chunk_size_q),
      .chunk_group_i     (GroupW'(chunk_group_q)),
      .chunk_tap_i       (chunk_tap_q),
      .chunk_first_i     (chunk_first_q),
      .chunk_last_i      (chunk_last_q),
      .chunk_position_i  (chunk_position_q),
      .a_release_i       (a_release),
      .store_base_i      (store_base_q),
      .a_next_i          (a_next_q),
      .a_cur_i           (a_cur_q),
      .w_next_i          (w_next_q),
      .w_cur_i           (w_cur_q),
      .p_next_i          (p_next_q),
      .p_first_i         (p_first_q),
      .c_next_i          (c_next_q),
      .load_valid_o      (tile_load_valid),
      .load_o            (tile_load),
      .compute_valid_o   (tile_compute_valid),
      .compute_o         (tile_compute),
      .post_valid_o      (tile_post_valid),
      .post_o            (tile_post),
      .store_valid_o     (tile_store_valid),
      .store_o           (tile_store)
  );

  // instructions of the running loop
  always_comb begin
    unique case (state_q)
      WAttn: begin
        walk_sched_load_valid_o    = attn_load_valid;
        walk_sched_load_o          = attn_load;
        walk_sched_compute_valid_o = attn_compute_valid;
        walk_sched_compute_o       = attn_compute;
        walk_sched_post_valid_o    = attn_post_valid;
        walk_sched_post_o          = attn_post;
        walk_sched_store_valid_o   = attn_store_valid;
        walk_sched_store_o         = attn_store;
      end
      WRoi: begin
        walk_sched_load_valid_o    = roi_load_valid;
        walk_sched_load_o          = roi_load;
        walk_sched_compute_valid_o = roi_compute_valid;
        walk_sched_compute_o       = roi_compute;
        walk_sched_post_valid_o    = roi_post_valid;
        walk_sched_post_o          = roi_post;
        walk_sched_store_valid_o   = roi_store_valid;
        walk_sched_store_o         = roi_store;
      end
      default: begin
        walk_sched_load_valid_o    = tile_load_valid;
        walk_sched_load_o          = tile_load;
        walk_sched_compute_valid_o = tile_compute_valid;
        walk_sched_compute_o       = tile_compute;
        walk_sched_post_valid_o    = tile_post_valid;
        walk_sched_post_o          = tile_post;
        walk_sched_store_valid_o   = tile_store_valid;
        walk_sched_store_o         = tile_store;
      end
    endcase
  end

  // Writer roles, which only the attention loop's window and record loads split over several
  // loads of one buffer.
  assign walk_sched_load_first_o = (state_q != WAttn) || attn_load_first;
  assign walk_sched_load_last_o = (state_q != WAttn) || attn_load_last;

  assign walk_busy_o = (state_q != WIdle);

endmodule
