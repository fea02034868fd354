module kb_tile_seq_attn
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_all_clear_i,
    input  logic            cmd_attn_valid_i,
    input  kb_compute_t     cmd_attn_i,
    output logic            attn_cmd_ready_o,
    output logic            attn_busy_o,
    output logic            seq_agen_ref_req_valid_o,
    output kb_ref_request_t seq_agen_ref_req_o,
    input  logic            seq_agen_ref_req_ready_i,
    input  logic            agen_seq_ref_valid_i,
    input  kb_ref_point_t   agen_seq_ref_i,
    output logic            agen_seq_ref_ready_o,
    output logic            attn_step_valid_o,
    output kb_step_t        attn_step_o,
    output kb_deform_step_t attn_deform_o,
    output kb_attn_step_t   attn_point_o,
    input  logic            attn_step_ready_i,
    input  logic            roi_attn_map_write_i,
    input  kb_level_t       roi_attn_map_i,
    output kb_level_t       attn_roi_map_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned SlotPtrW = 2;
  localparam int unsigned QueryW = PixelW;
  localparam int unsigned RecordW = OfsHalfAddrW + 1;
  localparam int unsigned ProductW = RefW + DimW;
  localparam int unsigned ScaleShift = 10;
  // half a 1/64 pixel up for the rounding, 32 of them down to the pixel centre
  localparam logic [ProductW:0] CentreOffset = (ProductW + 1)'((32 << ScaleShift) - 512);

  typedef struct packed {
    logic                    c_buffer;
    logic                    a_buffer;
    logic                    c_last;
    logic                    a_done;
    logic                    o_last;
    logic                    o_half;
    logic                    acc_map_low;
    logic [GroupW-1:0]       group;
    logic [AttnLevelW-1:0]   levels_last;
    logic [AttnPointW-1:0]   points_last;
    logic [QueryW-1:0]       query_last;
    logic [7:0]              queries;
    logic [OfsHalfAddrW-1:0] ref_word;
  } attn_cmd_t;

  typedef struct packed {
    logic [RefW-1:0] ry;
    logic [RefW-1:0] rx;
    logic [DimW-1:0] height;
    logic [DimW-1:0] width;
  } scale_t;

  typedef struct packed {
    logic signed [AttnPosW-1:0] base_y;
    logic signed [AttnPosW-1:0] base_x;
  } base_t;

  // level table
  kb_level_t [AttnLevels-1:0] table_q;
  logic                       level_write;

  // computes, written at accept and read by the base stage and the step stage
  attn_cmd_t [     Slots-1:0] slot_q;
  attn_cmd_t                  slot_d;
  logic      [  SlotPtrW-1:0] write_ptr_q;
  logic      [  SlotPtrW-1:0] base_ptr_q;
  logic      [  SlotPtrW-1:0] step_ptr_q;
  logic                       compute_accept;
  logic                       slots_empty;
  logic                       slots_full;
  // each stage reads its own fields of a compute
  // verilator lint_off UNUSEDSIGNAL
  attn_cmd_t                  base_cmd;
  attn_cmd_t                  step_cmd;
  // verilator lint_on UNUSEDSIGNAL

  // reference points and the scale stage
  logic                       request_sent_q;
  logic                       base_pending;
  logic                       base_running;
  logic      [    QueryW-1:0] base_query_q;
  logic      [AttnLevelW-1:0] base_level_q;
  logic                       scale_valid_q;
  scale_t                     scale_q;
  scale_t                     scale_d;
  logic                       scale_ready;
  logic                       scale_load;
  logic                       base_last_level;
  logic                       base_last_query;
  logic      [  ProductW-1:0] product_y;
  logic      [  ProductW-1:0] product_x;
  logic      [    ProductW:0] centre_y;
  logic      [    ProductW:0] centre_x;
  base_t                      base_in;
  logic                       base_in_ready;
  logic      [           1:0] base_count;

  // point steps
  logic                       base_valid;
  base_t                      base_head;
  logic                       step_fire;
  logic      [AttnPointW-1:0] point_q;
  logic      [AttnLevelW-1:0] level_q;
  logic      [    QueryW-1:0] query_q;
  logic      [   RecordW-1:0] record_q;
  logic                       level_end;
  logic                       point_last;
  logic                       step_last;
  kb_level_t                  step_level;

  // accepted entries: a level entry needs every compute of the previous table gone
  assign slots_empty = (write_ptr_q == step_ptr_q);
  assign slots_full = (write_ptr_q == {~step_ptr_q[SlotPtrW-1], step_ptr_q[SlotPtrW-2:0]});
  assign attn_cmd_ready_o = cmd_attn_i.level_entry ? slots_empty : !slots_full;
  assign level_write = cmd_attn_valid_i && cmd_attn_i.level_entry && slots_empty;
  assign compute_accept = cmd_attn_valid_i && !cmd_attn_i.level_entry && !slots_full;
  assign attn_busy_o = !slots_empty;

  // An ROI layer keeps its map in level 0, since the two walks never hold steps together.
  always_ff @(posedge clk_i) begin
    if (level_write) begin
      table_q[cmd_attn_i.level] <= kb_entry_level(cmd_attn_i);
    end else if (roi_attn_map_write_i) begin
      table_q[0] <= roi_attn_map_i;
    end
  end

  assign attn_roi_map_o = table_q[0];

  always_comb begin
    slot_d.c_buffer = cmd_attn_i.c_buffer;
    slot_d.a_buffer = cmd_attn_i.a_buffer;
    slot_d.c_last = cmd_attn_i.c_last;
    slot_d.a_done = cmd_attn_i.a_last && !cmd_attn_i.a_unused;
    slot_d.o_last = cmd_attn_i.o_last;
    slot_d.o_half = cmd_attn_i.o_half;
    slot_d.acc_map_low = (cmd_attn_i.levels_last != '0) || (cmd_attn_i.points_last != '0);
    slot_d.group = cmd_attn_i.first_group;
    slot_d.levels_last = cmd_attn_i.levels_last;
    slot_d.points_last = cmd_attn_i.points_last;
    slot_d.query_last = QueryW'(cmd_attn_i.tile_w - 1'b1);
    slot_d.queries = cmd_attn_i.tile_w;
    slot_d.ref_word = cmd_attn_i.ref_word;
  end

  always_ff @(posedge clk_i) begin
    if (compute_accept) begin
      slot_q[write_ptr_q[0]] <= slot_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (cmd_all_clear_i) begin
      write_ptr_q <= '0;
    end else if (compute_accept) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  assign base_cmd = slot_q[base_ptr_q[0]];
  assign step_cmd = slot_q[step_ptr_q[0]];

  // reference request, one per compute, ahead of its reference points
  assign base_pending = (base_ptr_q != write_ptr_q);
  assign base_running = base_pending && request_sent_q;
  assign seq_agen_ref_req_valid_o = base_pending && !request_sent_q;
  assign seq_agen_ref_req_o.o_half = base_cmd.o_half;
  assign seq_agen_ref_req_o.word = base_cmd.ref_word;
  assign seq_agen_ref_req_o.queries = base_cmd.queries;

  // base positions: one query's reference point, then its levels one per cycle
  assign base_last_level = (base_level_q == base_cmd.levels_last);
  assign base_last_query = (base_query_q == base_cmd.query_last);
  assign scale_ready = !scale_valid_q || base_in_ready;
  assign scale_load = base_running && scale_ready && ((base_level_q != '0) || agen_seq_ref_valid_i);
  assign agen_seq_ref_ready_o = base_running && scale_ready && (base_level_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_sent_q <= 1'b0;
      base_ptr_q <= '0;
      base_query_q <= '0;
      base_level_q <= '0;
    end else if (cmd_all_clear_i) begin
      request_sent_q <= 1'b0;
      base_ptr_q <= '0;
      base_query_q <= '0;
      base_level_q <= '0;
    end else begin
      if (seq_agen_ref_req_valid_o && seq_agen_ref_req_ready_i) begin
        request_sent_q <= 1'b1;
      end
      if (scale_load) begin
        if (!base_last_level) begin
          base_level_q <= base_level_q + 1'b1;
        end else if (!base_last_query) begin
          base_level_q <= '0;
          base_query_q <= base_query_q + 1'b1;
        end else begin
          base_level_q <= '0;
          base_query_q <= '0;
          base_ptr_q <= base_ptr_q + 1'b1;
          request_sent_q <= 1'b0;
        end
      end
    end
  end

  // The reference point stays in the scale register for the query's later levels. The level's
  // size is registered with it, so the multiply starts from flops.
  always_comb begin
    scale_d.height = table_q[base_level_q].height;
    scale_d.width  = table_q[base_level_q].width;
    if (base_level_q == '0) begin
      scale_d.ry = agen_seq_ref_i.ry;
      scale_d.rx = agen_seq_ref_i.rx;
    end else begin
      scale_d.ry = scale_q.ry;
      scale_d.rx = scale_q.rx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      scale_valid_q <= 1'b0;
    end else if (scale_ready) begin
      scale_valid_q <= scale_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_load) begin
      scale_q <= scale_d;
    end
  end

  // reference multiply, ((r x size + 512) >> 10) - 32 in 1/64 pixel
  assign product_y = ProductW'(scale_q.ry) * ProductW'(scale_q.height);
  assign product_x = ProductW'(scale_q.rx) * ProductW'(scale_q.width);
  assign centre_y = {1'b0, product_y} - CentreOffset;
  assign centre_x = {1'b0, product_x} - CentreOffset;
  assign base_in.base_y = AttnPosW'($signed(centre_y[ProductW:ScaleShift]));
  assign base_in.base_x = AttnPosW'($signed(centre_x[ProductW:ScaleShift]));

  kb_fifo #(
      .T    (base_t),
      .Depth(2)
  ) u_base (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (scale_valid_q),
      .in_ready_o (base_in_ready),
      .in_data_i  (base_in),
      .out_valid_o(base_valid),
      .out_ready_i(step_fire && level_end),
      .out_data_o (base_head),
      .count_o    (base_count)
  );

  // point steps: query by query, level by level, point by point
  assign step_fire  = attn_step_valid_o && attn_step_ready_i;
  assign level_end  = (point_q == step_cmd.points_last);
  assign point_last = level_end && (level_q == step_cmd.levels_last);
  assign step_last  = point_last && (query_q == step_cmd.query_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q <= '0;
      level_q <= '0;
      query_q <= '0;
      record_q <= '0;
      step_ptr_q <= '0;
    end else if (cmd_all_clear_i) begin
      point_q <= '0;
      level_q <= '0;
      query_q <= '0;
      record_q <= '0;
      step_ptr_q <= '0;
    end else if (step_fire) begin
      record_q <= step_last ? '0 : record_q + 1'b1;
      if (!level_end) begin
        point_q <= point_q + 1'b1;
      end else begin
        point_q <= '0;
        if (!point_last) begin
          level_q <= level_q + 1'b1;
        end else begin
          level_q <= '0;
          if (!step_last) begin
            query_q <= query_q + 1'b1;
          end else begin
            query_q <= '0;
            step_ptr_q <= step_ptr_q + 1'b1;
          end
        end
      end
    end
  end

  assign step_level = table_q[level_q];
  assign attn_step_valid_o = base_valid;

  // The reduced step of a query carries the pass and accumulator tags, the other points
  // leave the interpolator as bubbles. Every point is tagged a first write, so the accumulator
  // hazard rule never holds a point at the queue head.
  always_comb begin
    attn_step_o = '0;
    attn_step_o.tag.pixel = query_q;
    attn_step_o.tag.c_buffer = step_cmd.c_buffer;
    attn_step_o.tag.pass_start = point_last && (query_q == '0);
    attn_step_o.tag.first_pass = 1'b1;
    attn_step_o.tag.c_done = step_last && step_cmd.c_last;
    attn_step_o.tag.a_done = step_last && step_cmd.a_done;
    attn_step_o.tag.a_buffer = step_cmd.a_buffer;
    attn_step_o.tag.instr_last = step_last;
    attn_step_o.tag.acc_map_low = step_cmd.acc_map_low;
    attn_step_o.tag.attn = 1'b1;
    attn_step_o.tag.point_last = point_last;
    attn_step_o.tag.query_last_point = QueryPointW'(
        (QueryPointW'(step_cmd.levels_last) + 1'b1) * (QueryPointW'(step_cmd.points_last) + 1'b1)
        - 1'b1);
    attn_step_o.group = step_cmd.group;
    attn_step_o.deform = 1'b1;
    attn_step_o.mask_en = 1'b1;
    attn_step_o.window_y = PosW'(step_level.window_y);
    attn_step_o.window_x = PosW'(step_level.window_x);
    attn_step_o.in_h = step_level.height;
    attn_step_o.in_w = step_level.width;
    attn_step_o.half_width = step_level.half_width;
    attn_step_o.plane = PlaneW'(step_level.spad_base);
  end

  always_comb begin
    attn_deform_o = '0;
    attn_deform_o.o_done = step_last && step_cmd.o_last;
    attn_deform_o.window_h = step_level.window_h;
    attn_deform_o.window_w = step_level.window_w;
    attn_deform_o.in_base = step_level.line_base;
    attn_deform_o.in_row_stride = step_level.line_row_stride;
    attn_deform_o.in_group_stride = step_level.line_group_stride;
  end

  always_comb begin
    attn_point_o.level = level_q;
    attn_point_o.point = point_q;
    attn_point_o.o_half = step_cmd.o_half;
    attn_point_o.spad_base = step_level.spad_base;
    attn_point_o.record = record_q;
    attn_point_o.base_y = base_head.base_y;
    attn_point_o.base_x = base_head.base_x;
    attn_point_o.samples_log2 = '0;
    attn_point_o.load_group_odd = 1'b0;
  end

  // the other fields of a compute belong to the other modes
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{cmd_attn_i, base_count, centre_y[ScaleShift-1:0], centre_x[ScaleShift-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
