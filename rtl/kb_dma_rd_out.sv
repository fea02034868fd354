module kb_dma_rd_out
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              cmd_all_clear_i,
    input  logic                                              drain_i,
    input  logic                                              op_valid_i,
    input  kb_dma_rd_op_t                                     op_i,
    input  kb_dma_slot_map_t [LoadClasses-1:0][LoadSlots-1:0] slot_map_i,
    // descriptor and line data
    output logic                                              dma_cmd_desc_valid_o,
    output logic             [   AxiDataW-1:0]                dma_cmd_desc_data_o,
    output logic                                              dma_cmd_desc_last_o,
    output logic             [CmdReadTagW-1:0]                dma_cmd_desc_tag_o,
    output logic                                              dma_gather_line_valid_o,
    output logic             [            5:0]                dma_gather_line_tag_o,
    output logic                                              dma_gather_line_beat_o,
    output logic             [   AxiDataW-1:0]                dma_gather_line_data_o,
    // on-chip write
    output logic                                              dma_spad_wr_valid_o,
    output kb_dma_wr_t                                        dma_spad_wr_o,
    // burst completions
    output logic             [LoadClasses-1:0]                complete_o,
    output logic             [  LoadSlotW-1:0]                complete_slot_o,
    output logic                                              busy_o
);

  typedef struct packed {
    logic                  write;
    logic                  complete;
    logic [1:0]            load_class;
    logic [LoadSlotW-1:0]  slot;
    kb_dst_e               dst;
    logic                  buffer;
    logic                  wide;
    logic [WgtWordW-1:0]   data;
    logic [HalfWidthW-1:0] x;
    logic [HalfWidthW-1:0] y;
    logic [GroupW-1:0]     g;
    logic [HalfWidthW-1:0] half_width;
    logic [PlaneW-1:0]     plane;
    logic [ActAddrW-1:0]   act_base;
    logic [MapIdxW-1:0]    base;
    logic [MapIdxW-1:0]    part1;
    logic [MapIdxW-1:0]    part2;
    logic [MapIdxW-1:0]    part3;
  } place_t;

  logic                              is_load;
  kb_dma_slot_map_t                  slot;
  logic             [2*AxiDataW-1:0] shifted;
  logic             [  AxiDataW-1:0] element;
  logic             [  AxiStrbW-1:0] keep;
  logic             [   MapIdxW-1:0] index          [4];
  place_t                            place_next;
  logic                              place_valid_q;
  place_t                            place_q;

  kb_act_loc_t                       act_loc;
  logic             [   MapIdxW-1:0] unit;
  kb_dma_wr_t                        wr_next;
  logic                              out_valid_q;
  logic                              out_write_q;
  logic                              out_complete_q;
  logic             [           1:0] out_class_q;
  logic             [ LoadSlotW-1:0] out_slot_q;
  kb_dma_wr_t                        out_q;

  // descriptor and line beats leave straight from the step register
  assign dma_cmd_desc_valid_o = op_valid_i && !drain_i && (op_i.kind == KindDesc);
  assign dma_cmd_desc_data_o = op_i.window[AxiDataW-1:0];
  assign dma_cmd_desc_last_o = op_i.last;
  assign dma_cmd_desc_tag_o = op_i.tag[CmdReadTagW-1:0];
  assign dma_gather_line_valid_o = op_valid_i && !drain_i && (op_i.kind == KindLine);
  assign dma_gather_line_tag_o = op_i.tag;
  assign dma_gather_line_beat_o = op_i.beat;
  assign dma_gather_line_data_o = op_i.window[AxiDataW-1:0];

  // byte rotator and zero fill
  assign is_load = op_valid_i && (op_i.kind == KindLoad);
  assign shifted = op_i.window >> {op_i.shift, 3'b000};

  always_comb begin
    for (int b = 0; b < AxiStrbW; b++) begin
      keep[b] = (b < int'(op_i.size));
    end
    for (int b = 0; b < AxiStrbW; b++) begin
      element[8*b+:8] = keep[b] ? shifted[8*b+:8] : 8'h00;
    end
  end

  // placement terms
  always_comb begin
    slot = '0;
    for (int c = 0; c < LoadClasses; c++) begin
      if (op_i.load_class == 2'(c)) begin
        slot = slot_map_i[c][op_i.slot];
      end
    end
  end
  assign index[0] = op_i.i0;
  assign index[1] = op_i.i1;
  assign index[2] = op_i.i2;
  assign index[3] = op_i.i3;

  always_comb begin
    place_next = '0;
    place_next.write = op_i.write;
    place_next.complete = op_i.complete;
    place_next.load_class = op_i.load_class;
    place_next.slot = op_i.slot;
    place_next.dst = slot.map.dst;
    place_next.buffer = slot.map.buffer;
    place_next.wide = op_i.wide;
    place_next.data = op_i.wide ? op_i.window : {{AxiDataW{1'b0}}, element};
    place_next.x = HalfWidthW'(index[slot.map.x_dim]);
    place_next.y = HalfWidthW'(index[slot.map.y_dim]);
    place_next.g = GroupW'(index[slot.group_dim]);
    place_next.half_width = slot.map.half_width;
    place_next.plane = slot.map.plane;
    place_next.act_base = ActAddrW'(slot.map.word_base);
    place_next.base = slot.map.word_base + op_i.i0;
    place_next.part1 = MapIdxW'(op_i.i1 * slot.map.word_stride1);
    place_next.part2 = MapIdxW'(op_i.i2 * slot.map.word_stride2);
    place_next.part3 = MapIdxW'(op_i.i3 * slot.map.word_stride3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else if (cmd_all_clear_i || drain_i) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= is_load && (op_i.write || op_i.complete);
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_load) begin
      place_q <= place_next;
    end
  end

  // word address
  assign act_loc = kb_act_map(
      place_q.buffer, place_q.x, place_q.y, place_q.g, place_q.half_width, place_q.plane
  );
  assign unit = place_q.base + place_q.part1 + place_q.part2 + place_q.part3;

  always_comb begin
    wr_next = '0;
    wr_next.dst = place_q.dst;
    wr_next.wide = place_q.wide;
    wr_next.data = place_q.data;
    if (place_q.dst == DstAct) begin
      wr_next.bank = act_loc.bank;
      wr_next.addr = 11'(act_loc.addr + place_q.act_base);
    end else if (place_q.dst == DstWgt) begin
      wr_next.bank = ActBankW'(place_q.buffer);
      wr_next.addr = 11'(unit[MapIdxW-1:1]);
    end else begin
      wr_next.bank = ActBankW'(place_q.buffer);
      wr_next.addr = unit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_write_q <= 1'b0;
      out_complete_q <= 1'b0;
    end else if (cmd_all_clear_i || drain_i) begin
      out_valid_q <= 1'b0;
      out_write_q <= 1'b0;
      out_complete_q <= 1'b0;
    end else begin
      out_valid_q <= place_valid_q;
      out_write_q <= place_valid_q && place_q.write;
      out_complete_q <= place_valid_q && place_q.complete;
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_q) begin
      out_q <= wr_next;
      out_class_q <= place_q.load_class;
      out_slot_q <= place_q.slot;
    end
  end

  assign dma_spad_wr_valid_o = out_write_q && !drain_i;
  assign dma_spad_wr_o = out_q;

  always_comb begin
    complete_o = '0;
    complete_o[out_class_q] = out_complete_q;
  end

  assign complete_slot_o = out_slot_q;
  assign busy_o = place_valid_q || out_valid_q;

endmodule
