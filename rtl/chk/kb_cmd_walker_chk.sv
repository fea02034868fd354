module kb_cmd_walker_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            client_walk_enable_i,
    input logic                            client_walk_cut_i,
    input kb_resume_t                      client_walk_resume_i,
    input logic                            walk_client_cut_o,
    input kb_resume_t                      walk_client_resume_o,
    input logic                            walk_busy_o,
    input kb_layer_t                       decode_walk_layer_i,
    input logic                            sched_walk_run_i,
    input logic                            sched_walk_idle_i,
    input logic                            walk_sched_start_o,
    input logic                            walk_sched_error_o,
    input logic                            sched_walk_o_post_queued_i,
    input logic          [LoadClasses-1:0] walk_sched_load_valid_o,
    input logic          [LoadClasses-1:0] sched_walk_load_ready_i,
    input kb_load_t                        walk_sched_load_o,
    input logic                            walk_sched_load_first_o,
    input logic                            walk_sched_load_last_o,
    input logic                            sched_walk_compute_ready_i,
    input logic                            walk_sched_compute_valid_o,
    input kb_compute_t                     walk_sched_compute_o,
    input logic                            walk_sched_post_valid_o,
    input kb_post_t                        walk_sched_post_o,
    input logic                            sched_walk_post_ready_i,
    input logic                            walk_sched_store_valid_o,
    input logic                            sched_walk_store_ready_i,
    input kb_cmd_store_t                   walk_sched_store_o,
    input kb_layer_t                       layer_q
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // a fenced layer, or a failed one, starts only after every earlier layer completed
  a_fence :
  assert property (walk_sched_start_o && decode_walk_layer_i.fence |-> sched_walk_idle_i);

  a_error_in_order :
  assert property (walk_sched_error_o |-> sched_walk_idle_i);

  a_start_enabled :
  assert property (walk_sched_start_o || walk_sched_error_o
      |-> client_walk_enable_i && sched_walk_run_i);

  a_start_or_error :
  assert property (!(walk_sched_start_o && walk_sched_error_o));

  // one instruction at a time
  a_one_instruction :
  assert property ($onehot0(
      {
        walk_sched_load_valid_o,
        walk_sched_compute_valid_o,
        walk_sched_post_valid_o,
        walk_sched_store_valid_o
      }
  ));

  a_chunk_in_slice :
  assert property (walk_sched_compute_valid_o && !walk_sched_compute_o.codebook_entry
      && !(walk_sched_compute_o.op inside {OpAttn, OpRoi})
      |-> walk_sched_compute_o.first_tap
      < (walk_sched_compute_o.kernel_h * walk_sched_compute_o.kernel_w));

  // a depthwise chunk is one or both groups of its slice, from tap 0
  a_depthwise_chunk :
  assert property (walk_sched_compute_valid_o && (walk_sched_compute_o.op == OpDwConv)
      |-> (walk_sched_compute_o.first_tap == '0) && !walk_sched_compute_o.int4
      && ((8'(walk_sched_compute_o.blocks)
      == 8'(walk_sched_compute_o.kernel_h) * 8'(walk_sched_compute_o.kernel_w))
      || ((8'(walk_sched_compute_o.blocks)
      == 8'd2 * 8'(walk_sched_compute_o.kernel_h) * 8'(walk_sched_compute_o.kernel_w))
      && (walk_sched_compute_o.first_group == '0)))
      && (walk_sched_compute_o.first_group <= walk_sched_compute_o.group_last));

  // a pair chunk holds at most half a weight bank of each group and names both C buffers
  a_pair_chunk :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.pair
      |-> walk_sched_compute_o.deform_phase
      && (walk_sched_compute_o.blocks <= 6'(PairChunkBlocksMax)));

  a_deform_phase_op :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.deform_phase
      |-> walk_sched_compute_o.op == OpDeform);

  a_offset_post_roles :
  assert property (walk_sched_post_valid_o && (walk_sched_post_o.o_first
      || walk_sched_post_o.o_last) |-> walk_sched_post_o.offsets_mode
      && !walk_sched_post_o.offsets_store);

  a_offset_store_box :
  assert property (walk_sched_store_valid_o && layer_q.out_offsets
      |-> (walk_sched_store_o.store.box.group_dim == 2'd0)
      && (walk_sched_store_o.store.box.stride0 == 32'd16)
      && (walk_sched_store_o.store.box.count3 == 16'd1));

  // Attention sampling: the layer's level entries, in level order, ahead of its first tile.
  logic [AttnLevelW:0] levels_sent_q;
  logic                tile_compute;

  assign tile_compute = walk_sched_compute_valid_o && !walk_sched_compute_o.level_entry
      && !walk_sched_compute_o.codebook_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      levels_sent_q <= '0;
    end else if (walk_sched_start_o) begin
      levels_sent_q <= '0;
    end else if (walk_sched_compute_valid_o && sched_walk_compute_ready_i
                 && walk_sched_compute_o.level_entry) begin
      levels_sent_q <= levels_sent_q + 1'b1;
    end
  end

  a_level_entry_order :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.level_entry
      |-> layer_q.attn && (levels_sent_q == {1'b0, walk_sched_compute_o.level})
      && (walk_sched_compute_o.level <= layer_q.levels_last));

  a_attn_tile_after_levels :
  assert property (tile_compute && layer_q.attn
      |-> levels_sent_q == {1'b0, layer_q.levels_last} + 1'b1);

  a_attn_tile_roles :
  assert property (tile_compute && layer_q.attn |-> (walk_sched_compute_o.op == OpAttn)
      && walk_sched_compute_o.c_first && walk_sched_compute_o.c_last && walk_sched_compute_o.o_last
      && !walk_sched_compute_o.deform_phase && (walk_sched_compute_o.tile_h == 8'd1)
      && (walk_sched_compute_o.tile_w <= layer_q.tile_w));

  a_attn_op_only_in_attn :
  assert property (walk_sched_compute_valid_o && (walk_sched_compute_o.op == OpAttn)
      |-> layer_q.attn);

  // only window sets and record runs split a buffer's fill over several loads
  a_split_fill :
  assert property ((|walk_sched_load_valid_o) && !(walk_sched_load_first_o
      && walk_sched_load_last_o) |-> layer_q.attn
      && (walk_sched_load_o.map.dst inside {DstAct, DstRec}));

  // a record run waits for every queued first offset-mode POST, which is older
  a_rec_after_offset_posts :
  assert property (walk_sched_load_valid_o[LoadPof] && (walk_sched_load_o.map.dst == DstRec)
      && walk_sched_load_first_o |-> !sched_walk_o_post_queued_i);

  a_attn_post_one_group :
  assert property (walk_sched_post_valid_o && layer_q.attn
      |-> (walk_sched_post_o.groups == 2'd1) && !walk_sched_post_o.offsets_mode
      && (walk_sched_post_o.tile_h == 8'd1));

  // ROI alignment: each ROI's entry ahead of its COMPUTEs. An ROI starts with the first tile
  // of its group 0, so an entry is followed by exactly that COMPUTE and no other.
  logic roi_entry_taken;
  logic roi_tile;
  logic roi_start_tile;
  logic roi_window;
  logic roi_entry_open_q;

  assign roi_entry_taken = walk_sched_compute_valid_o && sched_walk_compute_ready_i
      && walk_sched_compute_o.roi_entry;
  assign roi_tile = walk_sched_compute_valid_o && (walk_sched_compute_o.op == OpRoi)
      && !walk_sched_compute_o.roi_entry;
  assign roi_start_tile = roi_tile && walk_sched_compute_o.roi_restart
      && (walk_sched_compute_o.first_group == '0);
  assign roi_window = walk_sched_load_valid_o[LoadAct] && layer_q.roi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roi_entry_open_q <= 1'b0;
    end else if (walk_sched_start_o) begin
      roi_entry_open_q <= 1'b0;
    end else if (roi_entry_taken) begin
      roi_entry_open_q <= 1'b1;
    end else if (roi_tile && sched_walk_compute_ready_i) begin
      roi_entry_open_q <= 1'b0;
    end
  end

  a_roi_op_only_in_roi :
  assert property (walk_sched_compute_valid_o && (walk_sched_compute_o.op == OpRoi)
      |-> layer_q.roi);

  a_roi_entry_once :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.roi_entry
      |-> !roi_entry_open_q && (walk_sched_compute_o.op == OpRoi));

  a_roi_entry_first :
  assert property (roi_tile |-> roi_entry_open_q == roi_start_tile);

  a_roi_tile_roles :
  assert property (roi_tile |-> walk_sched_compute_o.c_first && walk_sched_compute_o.c_last
      && !walk_sched_compute_o.o_last && !walk_sched_compute_o.deform_phase
      && (walk_sched_compute_o.tile_w == 8'(layer_q.out_w))
      && (walk_sched_compute_o.tile_h != '0) && (walk_sched_compute_o.tile_h <= layer_q.tile_h)
      && (!walk_sched_compute_o.a_unused || !walk_sched_compute_o.a_last));

  // An ROI window LOAD is the only writer of its buffer, and no ROI COMPUTE reads a buffer
  // whose window LOAD has not been issued or whose last reader has passed.
  logic [1:0] roi_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roi_loaded_q <= '0;
    end else if (walk_sched_start_o) begin
      roi_loaded_q <= '0;
    end else begin
      if (roi_window && sched_walk_load_ready_i[LoadAct]) begin
        roi_loaded_q[walk_sched_load_o.map.buffer] <= 1'b1;
      end
      if (roi_tile && sched_walk_compute_ready_i && walk_sched_compute_o.a_last) begin
        roi_loaded_q[walk_sched_compute_o.a_buffer] <= 1'b0;
      end
    end
  end

  a_roi_window_roles :
  assert property (roi_window |-> walk_sched_load_first_o && walk_sched_load_last_o
      && (walk_sched_load_o.map.dst == DstAct) && (walk_sched_load_o.box.group_dim == 2'd2)
      && !roi_loaded_q[walk_sched_load_o.map.buffer]);

  a_roi_reads_loaded :
  assert property (roi_tile && !walk_sched_compute_o.a_unused
      |-> roi_loaded_q[walk_sched_compute_o.a_buffer]);

  c_roi_all_groups :
  cover property (roi_window && sched_walk_load_ready_i[LoadAct]
      && (walk_sched_load_o.box.count2 != 16'd1));

  c_roi_group_load :
  cover property (roi_window && sched_walk_load_ready_i[LoadAct]
      && (walk_sched_load_o.box.count2 == 16'd1) && (layer_q.roi_groups_last != '0));

  c_roi_empty_window :
  cover property (roi_tile && walk_sched_compute_o.a_unused);

  c_attn_window_set :
  cover property (walk_sched_load_valid_o[LoadAct] && !walk_sched_load_first_o
      && walk_sched_load_last_o);

  c_attn_no_window :
  cover property (tile_compute && walk_sched_compute_o.a_unused);

  c_fence_wait :
  cover property (decode_walk_layer_i.fence && !sched_walk_idle_i && sched_walk_run_i);

  // Codebook weights: one entry with the layer's table ahead of its first COMPUTE, every
  // COMPUTE with the width of the weights it reads, and every weight LOAD as long as the
  // blocks of the COMPUTE that follows it, or the 16-byte units that hold its depthwise
  // elements from the position that the COMPUTE names.
  logic codebook_entry_taken;
  logic weighted_compute;
  logic codebook_sent_q;
  logic wgt_load_taken;
  int wgt_load_bytes_q;
  int wgt_load_elem_q;
  int wgt_load_units_q;
  logic wgt_load_base_odd_q;
  logic wgt_load_word_odd_q;
  int dw_offset;
  int dw_units;
  int block_bytes;
  int element_bytes;
  kb_codebook_e compute_codebook;

  assign codebook_entry_taken = walk_sched_compute_valid_o && sched_walk_compute_ready_i
      && walk_sched_compute_o.codebook_entry;
  assign weighted_compute = walk_sched_compute_valid_o && !walk_sched_compute_o.codebook_entry
      && !walk_sched_compute_o.level_entry && !walk_sched_compute_o.roi_entry
      && !(walk_sched_compute_o.op inside {OpAttn, OpRoi});
  assign wgt_load_taken = walk_sched_load_valid_o[LoadWgt] && sched_walk_load_ready_i[LoadWgt];
  assign block_bytes = BlockBytes >> int'(walk_sched_compute_o.codebook);
  assign element_bytes = 16 >> int'(walk_sched_compute_o.codebook);
  assign dw_offset = int'(walk_sched_compute_o.dw_position) * element_bytes;
  assign dw_units = (dw_offset % 16 + int'(walk_sched_compute_o.blocks) * element_bytes + 15) / 16;

  always_comb begin
    compute_codebook = layer_q.codebook;
    if ((walk_sched_compute_o.op inside {OpAttn, OpRoi})
        || ((walk_sched_compute_o.op == OpDeform) && !walk_sched_compute_o.deform_phase)) begin
      compute_codebook = CodebookPlain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codebook_sent_q <= 1'b0;
    end else if (walk_sched_start_o) begin
      codebook_sent_q <= 1'b0;
    end else if (codebook_entry_taken) begin
      codebook_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wgt_load_taken) begin
      wgt_load_bytes_q <= int'(walk_sched_load_o.box.count0)
          * int'(walk_sched_load_o.box.elem_bytes);
      wgt_load_elem_q <= int'(walk_sched_load_o.box.elem_bytes);
      wgt_load_units_q <= int'(walk_sched_load_o.box.count0);
      wgt_load_base_odd_q <= walk_sched_load_o.box.base[4];
      wgt_load_word_odd_q <= walk_sched_load_o.map.word_base[0];
    end
  end

  a_codebook_entry_once :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.codebook_entry
      |-> !codebook_sent_q && (layer_q.codebook != CodebookPlain)
      && (walk_sched_compute_o == kb_codebook_entry(
      layer_q.codebook_table
  )));

  a_codebook_entry_first :
  assert property (weighted_compute |-> codebook_sent_q == (layer_q.codebook != CodebookPlain));

  a_compute_codebook :
  assert property (walk_sched_compute_valid_o && !walk_sched_compute_o.codebook_entry
      |-> walk_sched_compute_o.codebook == compute_codebook);

  a_plain_layer_compute :
  assert property (walk_sched_compute_valid_o && (layer_q.codebook == CodebookPlain)
      |-> (walk_sched_compute_o.codebook == CodebookPlain) && !walk_sched_compute_o.codebook_entry);

  a_codebook_layer_mode :
  assert property (walk_sched_start_o && (decode_walk_layer_i.codebook != CodebookPlain)
      |-> (decode_walk_layer_i.op inside {OpConv, OpDwConv, OpDeform, OpMatmul})
      && !decode_walk_layer_i.int4);

  a_weight_load_length :
  assert property (weighted_compute && (walk_sched_compute_o.op != OpDwConv)
      |-> wgt_load_bytes_q == int'(walk_sched_compute_o.blocks) * block_bytes);

  a_weight_load_element :
  assert property (weighted_compute |-> wgt_load_elem_q == 16);

  a_depthwise_load_units :
  assert property (weighted_compute && (walk_sched_compute_o.op == OpDwConv)
      |-> (wgt_load_units_q == dw_units) && (wgt_load_base_odd_q == (dw_offset >= 16))
      && (wgt_load_word_odd_q == wgt_load_base_odd_q));

  // The tap count is odd, so the first element's position has the parity of its group in
  // every width, and that parity selects the accumulator half.
  a_depthwise_position :
  assert property (weighted_compute
      |-> (walk_sched_compute_o.op == OpDwConv) ? ((walk_sched_compute_o.group_odd
      == walk_sched_compute_o.dw_position[0]) && (walk_sched_compute_o.group_odd
      == walk_sched_compute_o.first_group[0])) : (walk_sched_compute_o.dw_position == '0));

  // Cut and resume. A cut follows a taken STORE, at least one since the layer's start or resume,
  // and nothing of the layer follows it. A tile layer is cut in the second cycle after the
  // tile's last STORE was taken, at the origin of the next tile, and a resumed tile layer's
  // first tile has the saved origin.
  logic                       any_valid;
  logic                       store_taken;
  logic                       tile_layer;
  logic                       stored_q;
  logic                       cut_seen_q;
  logic                       resumed_q;
  kb_tile_resume_t            cut_position;
  kb_tile_resume_t            next_position;
  // verilator lint_off UNUSEDSIGNAL
  kb_tile_resume_t            saved;
  // verilator lint_on UNUSEDSIGNAL
  logic            [DimW-1:0] saved_ox0_q;
  logic            [DimW-1:0] saved_oy0_q;
  logic            [DimW-1:0] compute_ox0;
  logic            [DimW-1:0] compute_oy0;
  logic            [DimW-1:0] last_ox0_q;
  logic            [DimW-1:0] last_oy0_q;
  logic            [     7:0] last_w_q;
  logic            [     7:0] last_h_q;

  assign any_valid = (|walk_sched_load_valid_o) || walk_sched_compute_valid_o
      || walk_sched_post_valid_o || walk_sched_store_valid_o;
  assign store_taken = walk_sched_store_valid_o && sched_walk_store_ready_i;
  assign tile_layer = !layer_q.attn && !layer_q.roi;
  assign cut_position = kb_tile_resume_t'(walk_client_resume_o);
  assign saved = kb_tile_resume_t'(client_walk_resume_i);
  assign compute_ox0 = DimW'((walk_sched_compute_o.origin_x + PosW'(layer_q.pad_left))
      >> (layer_q.stride_w == 2'd2));
  assign compute_oy0 = DimW'((walk_sched_compute_o.origin_y + PosW'(layer_q.pad_top))
      >> (layer_q.stride_h == 2'd2));

  always_comb begin
    next_position = '0;
    if ((last_ox0_q + DimW'(last_w_q)) < layer_q.out_w) begin
      next_position.ox0 = last_ox0_q + DimW'(last_w_q);
      next_position.oy0 = last_oy0_q;
    end else begin
      next_position.oy0 = last_oy0_q + DimW'(last_h_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q   <= 1'b0;
      cut_seen_q <= 1'b0;
      resumed_q  <= 1'b0;
    end else if (walk_sched_start_o) begin
      stored_q <= 1'b0;
      cut_seen_q <= 1'b0;
      resumed_q  <= (client_walk_resume_i != '0) && !decode_walk_layer_i.attn
          && !decode_walk_layer_i.roi;
    end else begin
      if (store_taken) begin
        stored_q <= 1'b1;
      end
      if (walk_client_cut_o) begin
        cut_seen_q <= 1'b1;
      end
      if (weighted_compute && sched_walk_compute_ready_i) begin
        resumed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_sched_start_o) begin
      saved_ox0_q <= saved.ox0;
      saved_oy0_q <= saved.oy0;
    end
    if (weighted_compute && sched_walk_compute_ready_i) begin
      last_ox0_q <= compute_ox0;
      last_oy0_q <= compute_oy0;
      last_w_q   <= walk_sched_compute_o.tile_w;
      last_h_q   <= walk_sched_compute_o.tile_h;
    end
  end

  a_cut_not_at_start :
  assert property (!(walk_client_cut_o && walk_sched_start_o));

  a_cut_requested :
  assert property (walk_client_cut_o |-> client_walk_cut_i || $past(client_walk_cut_i));

  a_cut_after_unit :
  assert property (walk_client_cut_o |-> stored_q && !cut_seen_q);

  a_cut_then_idle :
  assert property (walk_client_cut_o |=> !walk_busy_o);

  a_nothing_after_cut :
  assert property (walk_client_cut_o || cut_seen_q |-> !any_valid);

  a_tile_cut_boundary :
  assert property (walk_client_cut_o && tile_layer |-> $past(
      store_taken, 2
  ) && !$past(
      any_valid
  ) && !any_valid);

  a_tile_cut_position :
  assert property (walk_client_cut_o && tile_layer
      |-> (cut_position == next_position) && (cut_position.oy0 < layer_q.out_h));

  a_tile_resume_origin :
  assert property (weighted_compute && resumed_q
      |-> (compute_ox0 == saved_ox0_q) && (compute_oy0 == saved_oy0_q));

  c_cut_conv :
  cover property (walk_client_cut_o && (layer_q.op == OpConv) && !layer_q.int4
      && !layer_q.out_offsets && (layer_q.codebook == CodebookPlain));

  c_cut_int4 :
  cover property (walk_client_cut_o && layer_q.int4);

  c_cut_depthwise :
  cover property (walk_client_cut_o && (layer_q.op == OpDwConv));

  c_cut_deform_fused :
  cover property (walk_client_cut_o && layer_q.deform && !layer_q.ofs_mem);

  c_cut_deform_memory :
  cover property (walk_client_cut_o && layer_q.deform && layer_q.ofs_mem);

  c_cut_offset_output :
  cover property (walk_client_cut_o && layer_q.out_offsets);

  c_cut_matmul :
  cover property (walk_client_cut_o && (layer_q.op == OpMatmul));

  c_cut_codebook :
  cover property (walk_client_cut_o && tile_layer && (layer_q.codebook != CodebookPlain));

  c_resume_tile :
  cover property (weighted_compute && resumed_q);

  c_resume_row_and_column :
  cover property (weighted_compute && resumed_q && (saved_ox0_q != '0) && (saved_oy0_q != '0));

  // first COMPUTE of a resumed tile layer, by mode
  logic resumed_compute;

  assign resumed_compute = weighted_compute && resumed_q;

  c_resume_conv :
  cover property (resumed_compute && (layer_q.op == OpConv) && !layer_q.int4
      && !layer_q.out_offsets && (layer_q.codebook == CodebookPlain));

  c_resume_int4 :
  cover property (resumed_compute && layer_q.int4);

  c_resume_depthwise :
  cover property (resumed_compute && (layer_q.op == OpDwConv));

  c_resume_deform_fused :
  cover property (resumed_compute && layer_q.deform && !layer_q.ofs_mem);

  c_resume_deform_memory :
  cover property (resumed_compute && layer_q.deform && layer_q.ofs_mem);

  c_resume_offset_output :
  cover property (resumed_compute && layer_q.out_offsets);

  c_resume_matmul :
  cover property (resumed_compute && (layer_q.op == OpMatmul));

  c_resume_codebook :
  cover property (resumed_compute && (layer_q.codebook != CodebookPlain));

  c_codebook_index4 :
  cover property (codebook_entry_taken && (layer_q.codebook == CodebookIndex4));

  c_codebook_index2 :
  cover property (codebook_entry_taken && (layer_q.codebook == CodebookIndex2));

  c_codebook_depthwise :
  cover property (weighted_compute && (walk_sched_compute_o.op == OpDwConv)
      && (walk_sched_compute_o.codebook != CodebookPlain));

  c_codebook_offset_plain :
  cover property (weighted_compute && (walk_sched_compute_o.op == OpDeform)
      && !walk_sched_compute_o.deform_phase && (layer_q.codebook != CodebookPlain));

endmodule
