module kb_cmd_decode_level
  import kb_pkg::*;
  import kb_cmd_pkg::*;
#(
    parameter int unsigned AreaW = 17
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     decode_level_check_i,
    input  logic                                     decode_level_pick_i,
    input  kb_desc_t                                 decode_level_desc_i,
    input  logic                                     decode_level_beat_i,
    input  kb_level_t                                check_level_i,
    input  logic                                     check_lower_bad_i,
    input  logic                                     check_upper_bad_i,
    input  logic                                     check_window_bad_i,
    input  logic                                     check_empty_i,
    input  logic                                     decode_level_area_done_i,
    input  logic                                     decode_level_window_done_i,
    input  logic      [AttnLevelW-1:0]               decode_level_index_i,
    input  logic      [  AxiAddrW-1:0]               decode_level_product_i,
    output logic                                     level_decode_table_last_o,
    output logic                                     level_decode_layout_bad_o,
    output logic                                     level_decode_window_bad_o,
    output logic      [     AreaW-1:0]               level_decode_area_o,
    output logic      [AttnLevels-1:0]               level_decode_live_o,
    output kb_level_t [AttnLevels-1:0]               level_decode_levels_o,
    output logic      [AttnLevels-1:0][AxiAddrW-1:0] level_decode_window_base_o
);

  localparam int unsigned LineShift = 4;

  // the map fields of an ROI layer and the level count are all that is read here
  // verilator lint_off UNUSEDSIGNAL
  kb_desc_t                                 desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     is_roi;
  logic      [AttnLevels-1:0]               level_used;
  logic      [AttnLevels-1:0]               level_used_q;
  logic      [           2:0]               table_beat_q;
  logic                                     table_upper;
  logic      [AttnLevelW-1:0]               table_level;
  logic                                     table_upper_beat;
  logic                                     lower_bad_q;
  logic                                     layout_bad_q;
  logic                                     window_bad_q;
  logic                                     window_add_q;
  logic      [AttnLevelW-1:0]               window_level_q;
  logic      [     AreaW-1:0]               area_sum_q;
  logic      [AttnLevels-1:0]               live_q;
  kb_level_t [AttnLevels-1:0]               levels_q;
  logic      [AttnLevels-1:0][AxiAddrW-1:0] window_base_q;

  assign desc   = decode_level_desc_i;
  assign is_roi = (desc.ctrl.opcode == OpRoi);

  always_comb begin
    for (int l = 0; l < AttnLevels; l++) begin
      level_used[l] = (3'(l) < desc.attn.levels);
    end
  end

  // beat position in the table, two beats a level
  assign table_upper = table_beat_q[0];
  assign table_level = table_beat_q[2:1];
  assign table_upper_beat = decode_level_beat_i && table_upper;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_beat_q <= '0;
    end else if (decode_level_check_i) begin
      table_beat_q <= '0;
    end else if (decode_level_beat_i) begin
      table_beat_q <= table_beat_q + 1'b1;
    end
  end

  assign level_decode_table_last_o = (table_beat_q == 3'(LevelTableBeats - 1));

  // The level rules of each used level are taken when its second beat arrives.
  always_ff @(posedge clk_i) begin
    if (decode_level_check_i) begin
      level_used_q <= level_used;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_level_beat_i && !table_upper) begin
      lower_bad_q <= check_lower_bad_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_level_check_i) begin
      layout_bad_q <= 1'b0;
      window_bad_q <= 1'b0;
    end else if (table_upper_beat && level_used_q[table_level]) begin
      layout_bad_q <= layout_bad_q || lower_bad_q || check_upper_bad_i;
      window_bad_q <= window_bad_q || check_window_bad_i;
    end
  end

  assign level_decode_layout_bad_o = layout_bad_q;
  assign level_decode_window_bad_o = window_bad_q;

  // Each level is decoded from its two beats. Its window's memory address starts at the origin
  // pixel of row 0, and gains the origin row's offset later. Each window's scratchpad base is
  // the area of the windows before it.
  always_ff @(posedge clk_i) begin
    if (decode_level_check_i) begin
      live_q <= '0;
    end else if (table_upper_beat) begin
      live_q[table_level] <= level_used_q[table_level] && !check_empty_i;
    end
  end

  // An ROI layer's map takes the place of level 0, without a window.
  always_ff @(posedge clk_i) begin
    if (decode_level_check_i && is_roi) begin
      levels_q[0].line_base <= {desc.in_base_hi.hi, desc.in_base_lo[31:LineShift]};
      levels_q[0].line_row_stride <= desc.in_row_stride[31:LineShift];
      levels_q[0].line_group_stride <= desc.in_group_stride[31:LineShift];
      levels_q[0].width <= desc.in_size.lo;
      levels_q[0].height <= desc.in_size.hi;
      levels_q[0].window_x <= '0;
      levels_q[0].window_y <= '0;
      levels_q[0].window_w <= '0;
      levels_q[0].window_h <= '0;
      levels_q[0].half_width <= '0;
      levels_q[0].spad_base <= '0;
    end else if (decode_level_beat_i && !table_upper) begin
      levels_q[table_level].line_base <= check_level_i.line_base;
      levels_q[table_level].line_row_stride <= check_level_i.line_row_stride;
      levels_q[table_level].line_group_stride <= check_level_i.line_group_stride;
    end else if (decode_level_beat_i) begin
      levels_q[table_level].width <= check_level_i.width;
      levels_q[table_level].height <= check_level_i.height;
      levels_q[table_level].window_x <= check_level_i.window_x;
      levels_q[table_level].window_y <= check_level_i.window_y;
      levels_q[table_level].window_w <= check_level_i.window_w;
      levels_q[table_level].window_h <= check_level_i.window_h;
      levels_q[table_level].half_width <= check_level_i.half_width;
      levels_q[table_level].spad_base <= check_level_i.spad_base;
    end else if (decode_level_area_done_i) begin
      levels_q[decode_level_index_i].spad_base <= ActAddrW'(area_sum_q);
    end
  end

  // A window's memory address is summed from the registered level one cycle after its second
  // beat, so that no carry chain hangs off the beat's arrival.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_add_q <= 1'b0;
    end else begin
      window_add_q <= table_upper_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_upper_beat) begin
      window_level_q <= table_level;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < AttnLevels; l++) begin
      if (decode_level_check_i && is_roi && (l == 0)) begin
        window_base_q[l] <= kb_desc_addr(desc.in_base_lo, desc.in_base_hi.hi);
      end else if (decode_level_beat_i && !table_upper && (table_level == AttnLevelW'(l))) begin
        window_base_q[l] <= {check_level_i.line_base, LineShift'(0)};
      end else if (window_add_q && (window_level_q == AttnLevelW'(l))) begin
        window_base_q[l] <= window_base_q[l] + (AxiAddrW'(levels_q[l].window_x) << LineShift);
      end else if (decode_level_window_done_i && (decode_level_index_i == AttnLevelW'(l))) begin
        window_base_q[l] <= window_base_q[l] + (decode_level_product_i << LineShift);
      end
    end
  end

  // window area so far
  always_ff @(posedge clk_i) begin
    if (decode_level_pick_i) begin
      area_sum_q <= '0;
    end else if (decode_level_area_done_i) begin
      area_sum_q <= area_sum_q + AreaW'(decode_level_product_i);
    end
  end

  assign level_decode_area_o = area_sum_q;
  assign level_decode_live_o = live_q;
  assign level_decode_levels_o = levels_q;
  assign level_decode_window_base_o = window_base_q;

endmodule
