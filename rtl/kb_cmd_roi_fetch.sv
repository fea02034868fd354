module kb_cmd_roi_fetch
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       cmd_all_clear_i,
    input  logic                       sched_roi_run_i,
    input  logic                       walk_roi_start_i,
    input  logic        [ RoiIdxW-1:0] walk_roi_start_index_i,
    // the fields of other modes and the walker's derived fields are not read here
    // verilator lint_off UNUSEDSIGNAL
    input  kb_layer_t                  walk_roi_layer_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       roi_fetch_read_valid_o,
    output logic        [AxiAddrW-1:0] roi_fetch_read_addr_o,
    output logic                       roi_fetch_read_slot_o,
    input  logic                       fetch_roi_read_ready_i,
    input  logic                       fetch_roi_beat_valid_i,
    input  logic                       fetch_roi_beat_slot_i,
    input  logic        [AxiDataW-1:0] fetch_roi_beat_data_i,
    output logic                       roi_walk_valid_o,
    output kb_roi_rec_t                roi_walk_rec_o,
    input  logic                       walk_roi_ready_i
);

  localparam int unsigned Slots = 2;
  localparam int unsigned PlaneMax = 1024;
  localparam int unsigned WindowMax = 256;
  localparam int unsigned ProductW = 2 * HalfWidthW;
  localparam int unsigned RecordShift = $clog2(RoiRecordBytes);

  // layer
  logic                                       active_q;
  logic                                       all_q;
  logic                                       stop_q;
  logic         [   RoiIdxW-1:0]              index_q;
  logic         [   RoiIdxW-1:0]              last_q;
  logic         [   RoiIdxW-1:0]              stop_index_q;
  logic         [  AxiAddrW-1:0]              next_addr_q;
  logic         [  AxiAddrW-1:0]              addr_step;
  logic                                       skip_q;
  logic         [      DimW-1:0]              map_w_q;
  logic         [      DimW-1:0]              map_h_q;
  logic         [      DimW-1:0]              bins_q;
  logic         [    PlaneW-1:0]              group_limit_q;
  logic         [    PlaneW-1:0]              group_limit;

  // request
  logic                                       request_q;
  logic                                       request_slot_q;
  logic         [  AxiAddrW-1:0]              request_addr_q;
  logic                                       next_slot_q;
  logic                                       raise;

  // slots
  logic         [     Slots-1:0]              pending_q;
  logic         [     Slots-1:0]              upper_q;
  logic         [     Slots-1:0]              stale_q;
  logic         [     Slots-1:0]              held_q;
  logic         [     Slots-1:0]              busy;
  logic         [     Slots-1:0][RoiIdxW-1:0] slot_index_q;
  kb_roi_rec_t  [     Slots-1:0]              rec_q;
  logic                                       head_q;
  logic                                       head_drop;
  logic                                       pop;

  // arriving beat
  logic                                       beat;
  logic                                       beat_slot;
  logic                                       beat_upper;
  logic                                       beat_live;
  kb_roi_desc_t                               record;
  logic         [        DimW:0]              right;
  logic         [        DimW:0]              bottom;
  logic                                       empty;
  logic                                       window_bad;
  logic                                       arrive_bad;
  logic         [HalfWidthW-1:0]              window_w;
  logic         [HalfWidthW-1:0]              window_h;

  // plane check, one cycle after the second beat
  logic                                       check_q;
  logic                                       check_slot_q;
  logic         [HalfWidthW-1:0]              check_half_h_q;
  logic         [  ProductW-1:0]              plane;
  logic                                       plane_bad;

  // largest window plane for which every group of the map fits one buffer, 1024 / (C / 16)
  always_comb begin
    unique case (walk_roi_layer_i.roi_groups_last)
      4'd0:    group_limit = PlaneW'(1024);
      4'd1:    group_limit = PlaneW'(512);
      4'd2:    group_limit = PlaneW'(341);
      4'd3:    group_limit = PlaneW'(256);
      4'd4:    group_limit = PlaneW'(204);
      4'd5:    group_limit = PlaneW'(170);
      4'd6:    group_limit = PlaneW'(146);
      4'd7:    group_limit = PlaneW'(128);
      4'd8:    group_limit = PlaneW'(113);
      4'd9:    group_limit = PlaneW'(102);
      4'd10:   group_limit = PlaneW'(93);
      4'd11:   group_limit = PlaneW'(85);
      4'd12:   group_limit = PlaneW'(78);
      4'd13:   group_limit = PlaneW'(73);
      4'd14:   group_limit = PlaneW'(68);
      default: group_limit = PlaneW'(64);
    endcase
  end

  // layer start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      active_q <= 1'b0;
    end else if (walk_roi_start_i) begin
      active_q <= 1'b1;
    end
  end

  // a layer resumed at a later ROI steps its record address in the cycle after the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= walk_roi_start_i && (walk_roi_start_index_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      last_q        <= walk_roi_layer_i.rois_last;
      map_w_q       <= walk_roi_layer_i.in_w;
      map_h_q       <= walk_roi_layer_i.in_h;
      bins_q        <= walk_roi_layer_i.out_w;
      group_limit_q <= group_limit;
    end
  end

  // Records are read in ROI order into the two slots in turn, each slot once it is empty, and
  // none past R - 1 or after a failing record.
  assign busy = pending_q | held_q | (check_q ? (Slots'(1) << check_slot_q) : '0);
  assign raise = active_q && !walk_roi_start_i && !skip_q && !all_q && !stop_q
      && sched_roi_run_i && !request_q && !busy[next_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q   <= 1'b0;
      next_slot_q <= 1'b0;
      all_q       <= 1'b0;
      index_q     <= '0;
    end else if (cmd_all_clear_i) begin
      request_q   <= 1'b0;
      next_slot_q <= 1'b0;
      all_q       <= 1'b0;
      index_q     <= '0;
    end else if (walk_roi_start_i) begin
      request_q <= request_q && !fetch_roi_read_ready_i;
      all_q     <= 1'b0;
      index_q   <= walk_roi_start_index_i;
    end else if (raise) begin
      request_q   <= 1'b1;
      next_slot_q <= !next_slot_q;
      all_q       <= (index_q == last_q);
      index_q     <= index_q + 1'b1;
    end else if (fetch_roi_read_ready_i) begin
      request_q <= 1'b0;
    end
  end

  // The first record is at ofs_base + 32 r for a layer started at ROI r. The start, which
  // arrives late from the APB decode through the walker, only loads ofs_base, and the 32 r of a
  // resumed layer is added in the next cycle, before the first record read.
  assign addr_step = skip_q ? {(AxiAddrW - RoiIdxW - RecordShift)'(0), index_q, RecordShift'(0)}
      : AxiAddrW'(RoiRecordBytes);

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      next_addr_q <= walk_roi_layer_i.ofs_base;
    end else if (skip_q || raise) begin
      next_addr_q <= next_addr_q + addr_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raise) begin
      request_addr_q <= next_addr_q;
      request_slot_q <= next_slot_q;
    end
  end

  // arriving beats, the second one checked against the map and the bin grid
  assign beat = fetch_roi_beat_valid_i;
  assign beat_slot = fetch_roi_beat_slot_i;
  assign beat_upper = upper_q[beat_slot];
  assign beat_live = beat && !stale_q[beat_slot];
  assign record = kb_roi_desc_t'({fetch_roi_beat_data_i, fetch_roi_beat_data_i});

  assign empty = (record.window_w == '0) || (record.window_h == '0);
  assign right = {1'b0, record.window_x} + {1'b0, record.window_w};
  assign bottom = {1'b0, record.window_y} + {1'b0, record.window_h};

  always_comb begin
    if (empty) begin
      window_bad = (record.window_x != '0) || (record.window_y != '0)
          || (record.window_w != '0) || (record.window_h != '0);
    end else begin
      window_bad = (right > {1'b0, map_w_q}) || (bottom > {1'b0, map_h_q})
          || (record.window_w > DimW'(WindowMax)) || (record.window_h > DimW'(WindowMax));
    end
  end

  assign arrive_bad = (record.reserved != '0) || (DimW'(record.width_bins) > bins_q) || window_bad;
  assign window_w   = empty ? '0 : HalfWidthW'(record.window_w);
  assign window_h   = empty ? '0 : HalfWidthW'(record.window_h);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      upper_q   <= '0;
      stale_q   <= '0;
    end else if (cmd_all_clear_i) begin
      pending_q <= '0;
      upper_q   <= '0;
      stale_q   <= '0;
    end else begin
      // a read still out when a new layer starts is dropped as it arrives
      if (walk_roi_start_i) begin
        stale_q <= pending_q;
      end
      if (raise) begin
        pending_q[next_slot_q] <= 1'b1;
      end
      if (beat) begin
        upper_q[beat_slot] <= !beat_upper;
        if (beat_upper) begin
          pending_q[beat_slot] <= 1'b0;
          stale_q[beat_slot]   <= 1'b0;
        end
      end
    end
  end

  // A beat and a plane check in one cycle always name different slots.
  always_ff @(posedge clk_i) begin
    if (beat_live && !beat_upper) begin
      rec_q[beat_slot].affine.p0_x <= record.p0_x;
      rec_q[beat_slot].affine.p0_y <= record.p0_y;
      rec_q[beat_slot].affine.u_x  <= record.u_x;
      rec_q[beat_slot].affine.u_y  <= record.u_y;
    end
    if (beat_live && beat_upper) begin
      rec_q[beat_slot].affine.v_x <= record.v_x;
      rec_q[beat_slot].affine.v_y <= record.v_y;
      rec_q[beat_slot].window_x   <= empty ? '0 : record.window_x;
      rec_q[beat_slot].window_y   <= empty ? '0 : record.window_y;
      rec_q[beat_slot].window_w   <= window_w;
      rec_q[beat_slot].window_h   <= window_h;
      rec_q[beat_slot].half_width <= window_w[HalfWidthW-1:1] + HalfWidthW'(window_w[0]);
      rec_q[beat_slot].empty      <= empty;
      rec_q[beat_slot].width_bins <= record.width_bins;
      rec_q[beat_slot].error      <= arrive_bad;
    end
    if (check_q) begin
      rec_q[check_slot_q].plane      <= PlaneW'(plane);
      rec_q[check_slot_q].groups_fit <= (plane <= ProductW'(group_limit_q));
      rec_q[check_slot_q].error      <= rec_q[check_slot_q].error || plane_bad;
    end
  end

  // The plane of one group takes a multiply, so it is checked one cycle after the beat. A second
  // beat of the other slot can arrive in that cycle, and the two stages never name one slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      check_q <= 1'b0;
    end else begin
      check_q <= beat_live && beat_upper && !walk_roi_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_live && beat_upper) begin
      check_slot_q   <= beat_slot;
      check_half_h_q <= window_h[HalfWidthW-1:1] + HalfWidthW'(window_h[0]);
    end
  end

  assign plane = ProductW'(check_half_h_q) * ProductW'(rec_q[check_slot_q].half_width);
  assign plane_bad = (plane > ProductW'(PlaneMax));

  // The first failing record of the layer is the last one handed on. A record after it, which
  // may already be in, is dropped when it reaches the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (cmd_all_clear_i || walk_roi_start_i) begin
      stop_q <= 1'b0;
    end else if (check_q && (rec_q[check_slot_q].error || plane_bad)) begin
      stop_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raise) begin
      slot_index_q[next_slot_q] <= index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_q && (rec_q[check_slot_q].error || plane_bad)
        && (!stop_q || (slot_index_q[check_slot_q] < stop_index_q))) begin
      stop_index_q <= slot_index_q[check_slot_q];
    end
  end

  // in ROI order to the walker
  assign head_drop = held_q[head_q] && stop_q && (slot_index_q[head_q] > stop_index_q);
  assign pop = held_q[head_q] && !head_drop && walk_roi_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      head_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      held_q <= '0;
      head_q <= 1'b0;
    end else if (walk_roi_start_i) begin
      held_q <= '0;
      head_q <= next_slot_q;
    end else begin
      if (check_q) begin
        held_q[check_slot_q] <= 1'b1;
      end
      if (pop || head_drop) begin
        held_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
    end
  end

  assign roi_fetch_read_valid_o = request_q;
  assign roi_fetch_read_addr_o = request_addr_q;
  assign roi_fetch_read_slot_o = request_slot_q;
  assign roi_walk_valid_o = held_q[head_q] && !head_drop;
  assign roi_walk_rec_o = rec_q[head_q];

endmodule
