module kb_tile_seq_roi
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_all_clear_i,
    input  logic            cmd_roi_valid_i,
    input  kb_compute_t     cmd_roi_i,
    output logic            roi_cmd_ready_o,
    output logic            roi_busy_o,
    output logic            roi_step_valid_o,
    output kb_step_t        roi_step_o,
    output kb_deform_step_t roi_deform_o,
    output kb_attn_step_t   roi_point_o,
    input  logic            roi_step_ready_i,
    output logic            roi_attn_map_write_o,
    output kb_level_t       roi_attn_map_o,
    input  kb_level_t       attn_roi_map_i
);

  localparam int unsigned Slots = 2;
  localparam int unsigned SlotPtrW = 2;
  localparam int unsigned SampleW = 2;
  localparam int unsigned BinsW = 8;
  localparam int unsigned RoundShift = RoiFracW - FracW;
  localparam int unsigned PlaceW = RoiSumW - RoundShift + 1;
  localparam int unsigned EdgeW = DimW + 1 + FracW;
  localparam logic signed [PlaceW-1:0] BorderLow = -PlaceW'(64);
  localparam logic signed [AttnPosW-1:0] FarLow = -AttnPosW'(128);

  // fields of one COMPUTE that change between the COMPUTEs of an ROI
  typedef struct packed {
    logic                c_buffer;
    logic                a_buffer;
    logic                c_last;
    logic                a_done;
    logic                restart;
    logic                load_group_odd;
    logic [GroupW-1:0]   group;
    logic [ActAddrW-1:0] spad_base;
    logic [PixelW-1:0]   rows_last;
  } roi_cmd_t;

  // Fields that every COMPUTE between two ROI entries carries alike. The map itself is held in
  // level 0 of the attention walk's level table.
  typedef struct packed {
    logic [PixelW-1:0] cols_last;
    logic [BinsW-1:0]  width_bins;
    logic [1:0]        samples_log2;
  } roi_map_t;

  typedef struct packed {
    logic signed [RoiSumW-1:0] y;
    logic signed [RoiSumW-1:0] x;
  } roi_sum_t;

  // one generated step on its way out
  typedef struct packed {
    logic [PixelW-1:0]          pixel;
    logic                       point_last;
    logic                       step_last;
    logic                       full_bin;
    logic signed [AttnPosW-1:0] pos_y;
    logic signed [AttnPosW-1:0] pos_x;
  } roi_out_t;

  // A position rounded to 1/64 pixel, moved onto the map's edge from less than a pixel
  // outside, and brought to two pixels outside from farther, where every corner is outside.
  function automatic logic signed [AttnPosW-1:0] place(input logic signed [RoiSumW-1:0] sum,
                                                       input logic [DimW-1:0] size);
    logic signed [PlaceW-1:0] rounded;
    logic signed [PlaceW-1:0] edge_last;
    logic signed [PlaceW-1:0] edge_size;
    logic signed [PlaceW-1:0] far_high;
    rounded   = PlaceW'($signed(sum[RoiSumW-1:RoundShift])) + PlaceW'(sum[RoundShift-1]);
    edge_last = PlaceW'({(EdgeW - FracW)'(size) - 1'b1, {FracW{1'b0}}});
    edge_size = PlaceW'({(EdgeW - FracW)'(size), {FracW{1'b0}}});
    far_high  = PlaceW'({(EdgeW - FracW)'(size) + 1'b1, {FracW{1'b0}}});
    if (rounded < PlaceW'(FarLow)) begin
      return FarLow;
    end else if (rounded < 0 && rounded >= BorderLow) begin
      return '0;
    end else if (rounded > far_high) begin
      return AttnPosW'(far_high);
    end else if (rounded > edge_last && rounded <= edge_size) begin
      return AttnPosW'(edge_last);
    end
    return AttnPosW'(rounded);
  endfunction

  // ROI entry and computes
  kb_roi_affine_t                affine_q;
  roi_map_t                      map_q;
  kb_level_t                     map;
  roi_cmd_t       [   Slots-1:0] slot_q;
  roi_cmd_t                      slot_d;
  logic           [SlotPtrW-1:0] write_ptr_q;
  logic           [SlotPtrW-1:0] gen_ptr_q;
  logic           [SlotPtrW-1:0] step_ptr_q;
  logic                          entry_write;
  logic                          compute_accept;
  logic                          slots_empty;
  logic                          slots_full;
  logic           [  PixelW-1:0] gen_rows_last;
  logic                          load_restart;
  roi_cmd_t                      step_cmd;

  // generator
  logic                          gen_valid_q;
  logic           [ SampleW-1:0] sample_q;
  logic           [ SampleW-1:0] sample_row_q;
  logic           [  PixelW-1:0] bin_q;
  logic           [  PixelW-1:0] row_q;
  logic           [  PixelW-1:0] pixel_q;
  logic                          outside_q;
  roi_sum_t                      pos_q;
  roi_sum_t                      sample_row_start_q;
  roi_sum_t                      bin_start_q;
  roi_sum_t                      row_start_q;
  roi_sum_t                      start;
  roi_sum_t                      step_u;
  roi_sum_t                      step_v;
  roi_sum_t                      step_bin;
  roi_sum_t                      step_row;
  roi_sum_t                      step_bin_q;
  roi_sum_t                      step_row_q;
  roi_sum_t                      next_sample;
  roi_sum_t                      next_step;
  roi_sum_t                      next_start;
  logic           [ SampleW-1:0] samples_last;
  logic                          sample_end;
  logic                          sample_row_end;
  logic                          bin_end;
  logic                          line_end;
  logic                          gen_last;
  logic                          gen_fire;
  logic                          gen_finish;
  logic           [SlotPtrW-1:0] load_ptr;
  logic                          gen_load;
  logic                          bin_next_outside;

  // output
  roi_out_t                      out_d;
  roi_out_t                      out_head;
  logic                          out_ready;
  logic                          out_valid;
  logic                          step_fire;
  logic           [         1:0] out_count;

  // An entry waits until every step of the previous ROI has left, because the generator adds
  // its steps and the output takes the map fields of the held COMPUTEs.
  assign slots_empty = (write_ptr_q == step_ptr_q);
  assign slots_full = (write_ptr_q == {~step_ptr_q[SlotPtrW-1], step_ptr_q[SlotPtrW-2:0]});
  assign roi_cmd_ready_o = cmd_roi_i.roi_entry ? slots_empty : !slots_full;
  assign entry_write = cmd_roi_valid_i && cmd_roi_i.roi_entry && slots_empty;
  assign compute_accept = cmd_roi_valid_i && !cmd_roi_i.roi_entry && !slots_full;
  assign roi_busy_o = !slots_empty;

  always_ff @(posedge clk_i) begin
    if (entry_write) begin
      affine_q <= kb_entry_roi(cmd_roi_i);
    end
  end

  always_comb begin
    slot_d.c_buffer = cmd_roi_i.c_buffer;
    slot_d.a_buffer = cmd_roi_i.a_buffer;
    slot_d.c_last = cmd_roi_i.c_last;
    slot_d.a_done = cmd_roi_i.a_last && !cmd_roi_i.a_unused;
    slot_d.restart = cmd_roi_i.roi_restart;
    slot_d.load_group_odd = cmd_roi_i.first_group[0] ^ cmd_roi_i.slice_first_group[0];
    slot_d.group = cmd_roi_i.first_group;
    slot_d.spad_base = ActAddrW'(cmd_roi_i.plane);
    slot_d.rows_last = PixelW'(cmd_roi_i.tile_h - 1'b1);
  end

  // The map fields are written by every COMPUTE. Those of one ROI are equal, so a COMPUTE taken
  // while another of its ROI is walked changes nothing.
  always_ff @(posedge clk_i) begin
    if (compute_accept) begin
      slot_q[write_ptr_q[0]] <= slot_d;
      map_q.cols_last <= PixelW'(cmd_roi_i.tile_w - 1'b1);
      map_q.width_bins <= cmd_roi_i.roi_width_bins;
      map_q.samples_log2 <= cmd_roi_i.roi_samples_log2;
    end
  end

  assign roi_attn_map_write_o = compute_accept;
  assign roi_attn_map_o = kb_entry_level(cmd_roi_i);
  assign map = attn_roi_map_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (cmd_all_clear_i) begin
      write_ptr_q <= '0;
    end else if (compute_accept) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  assign gen_rows_last = slot_q[gen_ptr_q[0]].rows_last;
  assign step_cmd = slot_q[step_ptr_q[0]];

  // walk position: bin rows, bins, sample rows, samples
  assign samples_last = SampleW'((1 << map_q.samples_log2) - 1);
  assign sample_end = (sample_q == samples_last);
  assign sample_row_end = (sample_row_q == samples_last);
  assign bin_end = outside_q || (sample_end && sample_row_end);
  assign line_end = bin_end && (bin_q == map_q.cols_last);
  assign gen_last = line_end && (row_q == gen_rows_last);
  assign bin_next_outside = outside_q || ({1'b0, bin_q} + 1'b1 == map_q.width_bins);

  assign gen_fire = gen_valid_q && out_ready;
  assign gen_finish = gen_fire && gen_last;
  assign load_ptr = gen_finish ? gen_ptr_q + 1'b1 : gen_ptr_q;
  assign gen_load = (load_ptr != write_ptr_q) && (!gen_valid_q || gen_finish);
  assign load_restart = slot_q[load_ptr[0]].restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
      gen_ptr_q   <= '0;
    end else if (cmd_all_clear_i) begin
      gen_valid_q <= 1'b0;
      gen_ptr_q   <= '0;
    end else begin
      if (gen_load || gen_finish) begin
        gen_valid_q <= gen_load;
      end
      if (gen_finish) begin
        gen_ptr_q <= gen_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      sample_row_q <= '0;
      bin_q <= '0;
      row_q <= '0;
      pixel_q <= '0;
      outside_q <= 1'b0;
    end else if (gen_load) begin
      sample_q <= '0;
      sample_row_q <= '0;
      bin_q <= '0;
      row_q <= '0;
      pixel_q <= '0;
      outside_q <= (map_q.width_bins == '0);
    end else if (gen_fire) begin
      if (!bin_end) begin
        sample_q <= sample_end ? '0 : sample_q + 1'b1;
        sample_row_q <= sample_end ? sample_row_q + 1'b1 : sample_row_q;
      end else begin
        sample_q <= '0;
        sample_row_q <= '0;
        pixel_q <= pixel_q + 1'b1;
        if (!line_end) begin
          bin_q <= bin_q + 1'b1;
          outside_q <= bin_next_outside;
        end else begin
          bin_q <= '0;
          row_q <= row_q + 1'b1;
          outside_q <= (map_q.width_bins == '0);
        end
      end
    end
  end

  // Exact Q16.16 sums. One adder steps along a sample row, the other starts the next sample
  // row, bin or bin row from its own start register.
  assign start.y  = RoiSumW'(affine_q.p0_y);
  assign start.x  = RoiSumW'(affine_q.p0_x);
  assign step_u.y = RoiSumW'(affine_q.u_y);
  assign step_u.x = RoiSumW'(affine_q.u_x);
  assign step_v.y = RoiSumW'(affine_q.v_y);
  assign step_v.x = RoiSumW'(affine_q.v_x);

  // The bin and bin-row steps are shifted when a COMPUTE writes the sample count, so that no
  // shift by a register sits in front of the position adders. The ROI entry that loads the
  // steps precedes every COMPUTE of its ROI.
  always_ff @(posedge clk_i) begin
    if (compute_accept) begin
      step_bin_q.y <= step_u.y <<< cmd_roi_i.roi_samples_log2;
      step_bin_q.x <= step_u.x <<< cmd_roi_i.roi_samples_log2;
      step_row_q.y <= step_v.y <<< cmd_roi_i.roi_samples_log2;
      step_row_q.x <= step_v.x <<< cmd_roi_i.roi_samples_log2;
    end
  end

  assign step_bin = step_bin_q;
  assign step_row = step_row_q;

  assign next_sample.y = pos_q.y + step_u.y;
  assign next_sample.x = pos_q.x + step_u.x;

  always_comb begin
    if (line_end) begin
      next_start.y = row_start_q.y + step_row.y;
      next_start.x = row_start_q.x + step_row.x;
    end else if (bin_end) begin
      next_start.y = bin_start_q.y + step_bin.y;
      next_start.x = bin_start_q.x + step_bin.x;
    end else begin
      next_start.y = sample_row_start_q.y + step_v.y;
      next_start.x = sample_row_start_q.x + step_v.x;
    end
  end

  assign next_step = (bin_end || sample_end) ? next_start : next_sample;

  // A restart sets every register to P0, and a COMPUTE that continues its pair takes the bin
  // row that the previous one stepped to on its last sample.
  always_ff @(posedge clk_i) begin
    if (gen_load && load_restart) begin
      pos_q <= start;
      sample_row_start_q <= start;
      bin_start_q <= start;
      row_start_q <= start;
    end else if (gen_fire) begin
      pos_q <= next_step;
      if (bin_end || sample_end) begin
        sample_row_start_q <= next_start;
      end
      if (bin_end) begin
        bin_start_q <= next_start;
      end
      if (line_end) begin
        row_start_q <= next_start;
      end
    end
  end

  // Rounding and the border rule, with a bin past w_r sent two pixels left of the map.
  always_comb begin
    out_d.pixel = pixel_q;
    out_d.point_last = bin_end;
    out_d.step_last = gen_last;
    out_d.full_bin = !outside_q;
    if (outside_q) begin
      out_d.pos_y = FarLow;
      out_d.pos_x = FarLow;
    end else begin
      out_d.pos_y = place(pos_q.y, map.height);
      out_d.pos_x = place(pos_q.x, map.width);
    end
  end

  kb_fifo #(
      .T    (roi_out_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (gen_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_d),
      .out_valid_o(out_valid),
      .out_ready_i(roi_step_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign roi_step_valid_o = out_valid;
  assign step_fire = out_valid && roi_step_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_ptr_q <= '0;
    end else if (cmd_all_clear_i) begin
      step_ptr_q <= '0;
    end else if (step_fire && out_head.step_last) begin
      step_ptr_q <= step_ptr_q + 1'b1;
    end
  end

  // Each bin makes one array step on its last sample, a first write as in attention.
  always_comb begin
    roi_step_o = '0;
    roi_step_o.tag.pixel = out_head.pixel;
    roi_step_o.tag.c_buffer = step_cmd.c_buffer;
    roi_step_o.tag.pass_start = out_head.point_last && (out_head.pixel == '0);
    roi_step_o.tag.first_pass = 1'b1;
    roi_step_o.tag.c_done = out_head.step_last && step_cmd.c_last;
    roi_step_o.tag.a_done = out_head.step_last && step_cmd.a_done;
    roi_step_o.tag.a_buffer = step_cmd.a_buffer;
    roi_step_o.tag.instr_last = out_head.step_last;
    roi_step_o.tag.acc_map_low = (map_q.samples_log2 != '0);
    roi_step_o.tag.attn = 1'b1;
    roi_step_o.tag.point_last = out_head.point_last;
    roi_step_o.tag.roi = 1'b1;
    roi_step_o.tag.query_last_point = out_head.full_bin ?
        QueryPointW'((1 << (2 * map_q.samples_log2)) - 1) : '0;
    roi_step_o.group = step_cmd.group;
    roi_step_o.deform = 1'b1;
    roi_step_o.mask_en = (map_q.samples_log2 != '0);
    roi_step_o.window_y = PosW'(map.window_y);
    roi_step_o.window_x = PosW'(map.window_x);
    roi_step_o.in_h = map.height;
    roi_step_o.in_w = map.width;
    roi_step_o.half_width = map.half_width;
    roi_step_o.plane = PlaneW'(step_cmd.spad_base);
  end

  always_comb begin
    roi_deform_o = '0;
    roi_deform_o.window_h = map.window_h;
    roi_deform_o.window_w = map.window_w;
    roi_deform_o.in_base = map.line_base;
    roi_deform_o.in_row_stride = map.line_row_stride;
    roi_deform_o.in_group_stride = map.line_group_stride;
  end

  always_comb begin
    roi_point_o = '0;
    roi_point_o.spad_base = step_cmd.spad_base;
    roi_point_o.base_y = out_head.pos_y;
    roi_point_o.base_x = out_head.pos_x;
    roi_point_o.samples_log2 = map_q.samples_log2;
    roi_point_o.load_group_odd = step_cmd.load_group_odd;
  end

  // the other fields of a compute belong to the other modes
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{cmd_roi_i, out_count, step_cmd.restart, step_cmd.rows_last, map.spad_base};
  // verilator lint_on UNUSEDSIGNAL

endmodule
