module kb_cmd_walk_emit
  import kb_pkg::*;
  import kb_cmd_pkg::*;
#(
    localparam int unsigned CoordW = 16
) (
    // the instructions read only some fields of the layer and of the tile geometry
    // verilator lint_off UNUSEDSIGNAL
    input  kb_layer_t                       layer_i,
    input  logic signed   [     CoordW-1:0] origin_x_i,
    input  logic signed   [     CoordW-1:0] origin_y_i,
    input  logic signed   [     CoordW-1:0] window_x_i,
    input  logic signed   [     CoordW-1:0] window_y_i,
    input  logic          [           15:0] cols_i,
    input  logic          [           15:0] rows_i,
    input  logic          [   AxiAddrW-1:0] slice_base_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            load_par_i,
    input  logic                            load_act_i,
    input  logic                            load_wgt_i,
    input  logic                            load_ofs_i,
    input  logic                            compute_i,
    input  logic                            post_i,
    input  logic                            store_i,
    input  logic          [            7:0] tile_w_i,
    input  logic          [            7:0] tile_h_i,
    input  logic                            last_x_i,
    input  logic                            last_y_i,
    input  logic          [   AxiAddrW-1:0] ofs_base_i,
    input  logic                            phase_ofs_i,
    input  logic                            deform_phase_i,
    input  logic                            unit_both_i,
    input  logic                            unit_pair_i,
    input  logic                            unit_final_i,
    input  logic                            tile_final_unit_i,
    input  logic          [        OgW-1:0] og_i,
    input  logic          [            1:0] og_index_i,
    input  logic                            og_post_final_i,
    input  logic                            sub_i,
    input  logic                            par_sub_i,
    input  logic          [   AxiAddrW-1:0] par_addr_i,
    input  logic          [   AxiAddrW-1:0] act_base_i,
    input  logic          [GroupCountW-1:0] slice_i,
    input  logic                            slice_final_i,
    input  logic          [GroupCountW-1:0] slice_groups_i,
    input  logic          [     GroupW-1:0] slice_group_i,
    input  logic          [   AxiAddrW-1:0] wgt_addr_i,
    input  logic          [            1:0] wgt_narrow_i,
    input  logic          [            3:0] wgt_shift_i,
    input  logic                            codebook_pending_i,
    input  logic          [     ChunkW-1:0] chunk_size_i,
    input  logic          [     GroupW-1:0] chunk_group_i,
    input  logic          [       TapW-1:0] chunk_tap_i,
    input  logic                            chunk_first_i,
    input  logic                            chunk_last_i,
    input  logic          [DwPositionW-1:0] chunk_position_i,
    input  logic                            a_release_i,
    input  logic          [   AxiAddrW-1:0] store_base_i,
    input  logic                            a_next_i,
    input  logic                            a_cur_i,
    input  logic                            w_next_i,
    input  logic                            w_cur_i,
    input  logic                            p_next_i,
    input  logic                            p_first_i,
    input  logic                            c_next_i,
    output logic          [LoadClasses-1:0] load_valid_o,
    output kb_load_t                        load_o,
    output logic                            compute_valid_o,
    output kb_compute_t                     compute_o,
    output logic                            post_valid_o,
    output kb_post_t                        post_o,
    output logic                            store_valid_o,
    output kb_cmd_store_t                   store_o
);

  localparam int unsigned ElemBytes = 16;
  localparam int unsigned DwBlockShift = 4;
  localparam int unsigned BlockElemShift = 5;
  localparam int unsigned RecordBytes = 48;
  localparam int unsigned RecordElems = 3;
  localparam int unsigned RecordPitch = 4;

  logic              is_dw;
  logic [       2:0] groups;
  logic [       1:0] og_groups;
  logic [       4:0] og_last_bytes;
  logic [       7:0] store_w;
  logic [       7:0] store_h;
  logic [      15:0] run_elems;
  logic [       4:0] run_last_bytes;
  logic [       2:0] wgt_elem_shift;
  logic [ChunkW-1:0] dw_units;

  assign is_dw = (layer_i.op == OpDwConv);
  assign groups = 3'd1 << layer_i.groups_log2;
  assign store_w = tile_w_i >> layer_i.pool_x;
  assign store_h = tile_h_i >> layer_i.pool_y;
  assign wgt_elem_shift = 3'(BlockElemShift) - 3'(wgt_narrow_i);

  // channels of the posted group, the offset convolution having 27 x G of them
  always_comb begin
    og_groups = (og_post_final_i && layer_i.last_og_single) ? 2'd1 : 2'd2;
    og_last_bytes = og_post_final_i ? layer_i.out_last_bytes : 5'(ElemBytes);
    if (phase_ofs_i) begin
      og_groups = 2'd2;
      og_last_bytes = (layer_i.groups_log2 == '0) ? 5'd11 : 5'(ElemBytes);
    end
  end

  // Record bytes that one offset-output POST writes per pixel: G = 1 and 2 write whole records,
  // G = 4 splits at byte 20 of record 2, where the first POST's last channel ends.
  always_comb begin
    unique case (layer_i.groups_log2)
      2'd0: begin
        run_elems      = 16'd3;
        run_last_bytes = 5'(ElemBytes);
      end
      2'd1: begin
        run_elems      = 16'd6;
        run_last_bytes = 5'(ElemBytes);
      end
      default: begin
        run_elems      = og_i[1] ? 16'd5 : 16'd8;
        run_last_bytes = og_i[1] ? 5'd12 : 5'd4;
      end
    endcase
  end

  // whole 16-byte units that hold the depthwise chunk's elements
  assign dw_units = ChunkW'((10'(wgt_addr_i[DwBlockShift-1:0]) + (10'(chunk_size_i) << wgt_shift_i)
      + 10'd15) >> DwBlockShift);

  // load instructions
  always_comb begin
    load_valid_o = '0;
    load_o       = '0;
    if (load_par_i) begin
      load_valid_o[LoadPof] = 1'b1;
      load_o = kb_par_load(par_addr_i, unit_both_i ? par_sub_i : p_next_i);
    end
    if (load_ofs_i) begin
      // record r = pixel x G + group at on-chip words 4r to 4r + 2
      load_valid_o[LoadPof] = 1'b1;
      load_o.box.base = ofs_base_i;
      load_o.box.elem_bytes = 5'(ElemBytes);
      load_o.box.elem_last_bytes = 5'(ElemBytes);
      load_o.box.group_dim = 2'd3;
      load_o.box.count0 = 16'(RecordElems);
      load_o.box.stride0 = 32'(ElemBytes);
      load_o.box.count1 = 16'(groups);
      load_o.box.stride1 = 32'(RecordBytes);
      load_o.box.count2 = 16'(tile_w_i);
      load_o.box.stride2 = layer_i.ofs_pixel_stride;
      load_o.box.count3 = 16'(tile_h_i);
      load_o.box.stride3 = layer_i.ofs_row_stride;
      load_o.map.dst = DstOfs;
      load_o.map.word_stride1 = 11'(RecordPitch);
      load_o.map.word_stride2 = 11'(RecordPitch) << layer_i.groups_log2;
      load_o.map.word_stride3 = 11'(11'(tile_w_i) * (11'(RecordPitch) << layer_i.groups_log2));
    end
    if (load_act_i) begin
      load_valid_o[LoadAct] = 1'b1;
      load_o.box.base = act_base_i;
      load_o.box.elem_bytes = 5'(ElemBytes);
      load_o.box.elem_last_bytes = (slice_final_i && (!is_dw || og_post_final_i)) ?
          layer_i.in_last_bytes : 5'(ElemBytes);
      load_o.box.count3 = 16'd1;
      load_o.map.dst = DstAct;
      load_o.map.buffer = a_next_i;
      load_o.map.half_width = layer_i.half_width;
      load_o.map.plane = layer_i.plane;
      if (layer_i.window_group_first) begin
        load_o.box.group_dim = 2'd0;
        load_o.box.count0    = 16'(slice_groups_i);
        load_o.box.stride0   = layer_i.in_group_stride;
        load_o.box.count1    = cols_i;
        load_o.box.stride1   = layer_i.in_pixel_stride;
        load_o.box.count2    = rows_i;
        load_o.box.stride2   = layer_i.in_row_stride;
        load_o.map.x_dim     = 2'd1;
        load_o.map.y_dim     = 2'd2;
      end else begin
        load_o.box.group_dim = 2'd2;
        load_o.box.count0    = cols_i;
        load_o.box.stride0   = layer_i.in_pixel_stride;
        load_o.box.count1    = rows_i;
        load_o.box.stride1   = layer_i.in_row_stride;
        load_o.box.count2    = 16'(slice_groups_i);
        load_o.box.stride2   = layer_i.in_group_stride;
        load_o.map.x_dim     = 2'd0;
        load_o.map.y_dim     = 2'd1;
      end
    end
    if (load_wgt_i) begin
      load_valid_o[LoadWgt]      = 1'b1;
      load_o.box.base            = wgt_addr_i;
      load_o.box.elem_bytes      = 5'(ElemBytes);
      load_o.box.elem_last_bytes = 5'(ElemBytes);
      load_o.box.group_dim       = 2'd3;
      load_o.box.count0          = 16'(chunk_size_i) << wgt_elem_shift;
      load_o.box.count1          = 16'd1;
      load_o.box.count2          = 16'd1;
      load_o.box.count3          = 16'd1;
      load_o.box.stride0         = 32'(ElemBytes);
      load_o.map.dst             = DstWgt;
      load_o.map.buffer          = w_next_i;
      // the pair's second group takes the same blocks of the next output-channel group
      if (unit_pair_i) begin
        load_o.box.count1       = 16'd2;
        load_o.box.stride1      = layer_i.og_wgt_stride[31:0];
        load_o.map.word_stride1 = 11'(chunk_size_i) << wgt_elem_shift;
      end
      // whole 16-byte units of a depthwise chunk
      if (is_dw) begin
        load_o.box.base = {wgt_addr_i[AxiAddrW-1:DwBlockShift], DwBlockShift'(0)};
        load_o.box.count0 = 16'(dw_units);
        load_o.map.word_base = 11'(wgt_addr_i[DwBlockShift]);
      end
    end
  end

  // compute instruction
  always_comb begin
    compute_valid_o              = compute_i;
    compute_o                    = '0;
    compute_o.op                 = layer_i.op;
    compute_o.int4               = layer_i.int4;
    compute_o.kernel_h           = layer_i.kernel_h;
    compute_o.kernel_w           = layer_i.kernel_w;
    compute_o.stride_h           = layer_i.stride_h;
    compute_o.stride_w           = layer_i.stride_w;
    compute_o.dil_h              = layer_i.dil_h;
    compute_o.dil_w              = layer_i.dil_w;
    compute_o.tile_w             = tile_w_i;
    compute_o.tile_h             = tile_h_i;
    compute_o.origin_y           = PosW'(origin_y_i);
    compute_o.origin_x           = PosW'(origin_x_i);
    compute_o.window_y           = PosW'(window_y_i);
    compute_o.window_x           = PosW'(window_x_i);
    compute_o.in_h               = layer_i.in_h;
    compute_o.in_w               = layer_i.in_w;
    compute_o.half_width         = layer_i.half_width;
    compute_o.plane              = layer_i.plane;
    compute_o.pad_value          = layer_i.pad_value;
    compute_o.a_buffer           = a_cur_i;
    compute_o.w_buffer           = w_cur_i;
    compute_o.c_buffer           = unit_both_i ? sub_i : c_next_i;
    compute_o.first_group        = chunk_group_i;
    compute_o.first_tap          = chunk_tap_i;
    compute_o.blocks             = chunk_size_i;
    compute_o.c_first            = (slice_i == '0) && chunk_first_i;
    compute_o.c_last             = slice_final_i && chunk_last_i;
    compute_o.a_last             = a_release_i;
    compute_o.group_odd          = chunk_position_i[0];
    compute_o.dw_position        = chunk_position_i;
    compute_o.group_last         = GroupW'(slice_groups_i - 1'b1);
    compute_o.offset_groups_log2 = layer_i.groups_log2;
    compute_o.codebook           = kb_codebook_e'(wgt_narrow_i);
    if (deform_phase_i) begin
      compute_o.deform_phase      = 1'b1;
      compute_o.mask_en           = layer_i.mask_en;
      compute_o.pair              = unit_pair_i;
      compute_o.ofs_group_size    = layer_i.ofs_group_size;
      compute_o.slice_first_group = slice_group_i;
      compute_o.o_last            = tile_final_unit_i && slice_final_i && chunk_last_i;
      compute_o.line_base         = slice_base_i[AxiAddrW-1:LineAlignW];
      compute_o.line_row_stride   = layer_i.in_row_stride[31:LineAlignW];
      compute_o.line_group_stride = layer_i.in_group_stride[31:LineAlignW];
      compute_o.window_h          = HalfWidthW'(rows_i);
      compute_o.window_w          = HalfWidthW'(cols_i);
    end
    if (codebook_pending_i) begin
      compute_o = kb_codebook_entry(layer_i.codebook_table);
    end
  end

  // post-processing of one output-channel group, or of two in offset mode
  always_comb begin
    post_valid_o = post_i;
    post_o = '0;
    post_o.c_buffer = !unit_both_i && (c_next_i ^ (unit_pair_i && sub_i));
    post_o.p_buffer = !unit_both_i && (p_first_i ^ (unit_pair_i && sub_i));
    post_o.tile_w = tile_w_i;
    post_o.tile_h = tile_h_i;
    post_o.groups = og_groups;
    post_o.last_group_channels = og_last_bytes;
    post_o.pixel_major = layer_i.pixel_major || phase_ofs_i || layer_i.out_offsets;
    post_o.pool = phase_ofs_i ? PoolNone : layer_i.pool;
    post_o.relu = layer_i.relu;
    post_o.out_zero_point = layer_i.out_zero_point;
    post_o.clip_min = layer_i.clip_min;
    post_o.clip_max = layer_i.clip_max;
    post_o.og_index = og_index_i;
    post_o.offsets_mode = phase_ofs_i || layer_i.out_offsets;
    post_o.offsets_store = layer_i.out_offsets;
    post_o.c_both = unit_both_i;
    post_o.offset_groups_log2 = layer_i.groups_log2;
    post_o.o_first = phase_ofs_i && (og_i == '0);
    post_o.o_last = phase_ofs_i && unit_final_i;
  end

  // store of the post-processor's stream
  always_comb begin
    store_valid_o = store_i;
    store_o = '0;
    store_o.desc_last = tile_final_unit_i && last_x_i && last_y_i && (!unit_pair_i || sub_i);
    store_o.store.box.base = store_base_i;
    store_o.store.box.elem_bytes = 5'(ElemBytes);
    store_o.store.box.elem_last_bytes = og_last_bytes;
    store_o.store.box.count3 = 16'd1;
    if (layer_i.out_offsets) begin
      store_o.store.box.elem_last_bytes = run_last_bytes;
      store_o.store.box.group_dim       = 2'd0;
      store_o.store.box.count0          = run_elems;
      store_o.store.box.stride0         = 32'(ElemBytes);
      store_o.store.box.count1          = 16'(store_w);
      store_o.store.box.stride1         = layer_i.out_pixel_stride;
      store_o.store.box.count2          = 16'(store_h);
      store_o.store.box.stride2         = layer_i.out_row_stride;
    end else if (layer_i.pixel_major) begin
      store_o.store.box.group_dim = 2'd0;
      store_o.store.box.count0    = 16'(og_groups);
      store_o.store.box.stride0   = layer_i.out_group_stride;
      store_o.store.box.count1    = 16'(store_w);
      store_o.store.box.stride1   = layer_i.out_pixel_stride;
      store_o.store.box.count2    = 16'(store_h);
      store_o.store.box.stride2   = layer_i.out_row_stride;
    end else begin
      store_o.store.box.group_dim = 2'd2;
      store_o.store.box.count0    = 16'(store_w);
      store_o.store.box.stride0   = layer_i.out_pixel_stride;
      store_o.store.box.count1    = 16'(store_h);
      store_o.store.box.stride1   = layer_i.out_row_stride;
      store_o.store.box.count2    = 16'(og_groups);
      store_o.store.box.stride2   = layer_i.out_group_stride;
    end
  end

endmodule
