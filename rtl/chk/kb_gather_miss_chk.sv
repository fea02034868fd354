module kb_gather_miss_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_all_clear_i,
    input logic cmd_all_abort_i,
    input logic agen_gather_sample_valid_i,
    input kb_sample_t agen_gather_sample_i,
    input kb_gather_line_t agen_gather_line_i,
    input logic agen_gather_sample_ready_o,
    input logic miss_queue_sample_valid_o,
    input kb_sample_t miss_queue_sample_o,
    input logic miss_queue_sample_ready_i,
    input logic queue_miss_head_hit_i,
    input logic [SlotW-1:0] queue_miss_head_slot_i,
    input logic miss_queue_head_ready_o,
    input logic queue_miss_pop_i,
    input logic gather_dma_line_valid_o,
    input logic [AxiAddrW-1:0] gather_dma_line_addr_o,
    input logic gather_dma_line_beats_o,
    input logic [LineTagW-1:0] gather_dma_line_tag_o,
    input logic gather_dma_line_ready_i,
    input logic dma_gather_line_valid_i,
    input logic [LineTagW-1:0] dma_gather_line_tag_i,
    input logic dma_gather_line_beat_i,
    input kb_line_key_t [LinePools-1:0][PoolEntries-1:0] key_q,
    input logic [LinePools-1:0][PoolEntries-1:0][UserW-1:0] users_q,
    input logic [LinePools-1:0][PoolEntries-1:0] held,
    input logic [LinePools-1:0] line_alloc,
    input logic [LinePools-1:0] line_merge,
    input logic [LinePools-1:0] line_release,
    input logic [LinePools-1:0][EntryW-1:0] free_entry,
    input logic [LinePools-1:0] bypass,
    input logic [LinePools-1:0] entry_live,
    input logic [LinePools-1:0] alloc_matched,
    input logic [LinePools-1:0][EntryW-1:0] alloc_match,
    input logic alloc_fire,
    input logic alloc_miss,
    input logic free_slot_any,
    input logic [LinePools-1:0] free_entry_any,
    input logic [LinePools-1:0] new_line,
    input logic valid_q2,
    input logic valid_q3,
    input logic free_q3,
    input logic [MissSlots-1:0] slot_valid_q,
    input kb_miss_slot_t [MissSlots-1:0] slot_q,
    input kb_miss_slot_t head_slot,
    input logic [LinePools-1:0] request_space,
    input logic [MissSlots-1:0][LinePools-1:0] slot_line_ok_q,
    input kb_line_key_t [LinePools-1:0] alloc_key,
    input logic [LinePools-1:0] alloc_need,
    input logic [LinePools-1:0][PoolEntries-1:0][LinePixels-1:0] arrived_q,
    input logic [EntryW-1:0] beat_entry,
    input logic beat_pixel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Tags = LinePools * PoolEntries;
  localparam int unsigned OrderDepth = 1024;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  typedef struct packed {
    logic             hit;
    logic [SlotW-1:0] slot;
  } order_t;

  logic                     request_fire;
  logic   [  Tags-1:0]      requested_q;
  logic   [  Tags-1:0]      on_bus_q;
  logic   [  Tags-1:0][1:0] beats_due_q;
  logic   [  EntryW:0]      request_index;
  logic   [  EntryW:0]      beat_index;
  logic                     duplicate_line;
  logic                     users_wrong;
  logic                     slot_entry_dead;

  order_t                   order_q         [OrderDepth];
  logic   [  OrderW:0]      order_count_q;
  logic   [OrderW-1:0]      order_wr_q;
  logic   [OrderW-1:0]      order_rd_q;
  order_t                   order_head;

  assign request_fire = gather_dma_line_valid_o && gather_dma_line_ready_i;
  assign request_index = gather_dma_line_tag_o;
  assign beat_index = dma_gather_line_tag_i;

  // requests and beats per tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
      on_bus_q <= '0;
      beats_due_q <= '0;
    end else if (cmd_all_clear_i) begin
      requested_q <= '0;
      on_bus_q <= '0;
      beats_due_q <= '0;
    end else begin
      for (int p = 0; p < LinePools; p++) begin
        if (line_alloc[p]) begin
          requested_q[p*PoolEntries+int'(free_entry[p])] <= 1'b0;
        end
      end
      if (request_fire) begin
        requested_q[request_index] <= 1'b1;
        on_bus_q[request_index] <= 1'b1;
        beats_due_q[request_index] <= gather_dma_line_beats_o ? 2'b11 : 2'b01;
      end
      if (dma_gather_line_valid_i) begin
        beats_due_q[beat_index][dma_gather_line_beat_i] <= 1'b0;
        if ((beats_due_q[beat_index] & ~(2'b01 << dma_gather_line_beat_i)) == 2'b00) begin
          on_bus_q[beat_index] <= 1'b0;
        end
      end
    end
  end

  // table consistency
  always_comb begin
    duplicate_line = 1'b0;
    users_wrong = 1'b0;
    slot_entry_dead = 1'b0;
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        int unsigned count;
        for (int j = i + 1; j < PoolEntries; j++) begin
          if ((users_q[p][i] != '0) && (users_q[p][j] != '0) && (key_q[p][i] == key_q[p][j])) begin
            duplicate_line = 1'b1;
          end
        end
        count = 0;
        for (int s = 0; s < MissSlots; s++) begin
          if (slot_valid_q[s] && slot_q[s].need[p] && (slot_q[s].entry[p] == EntryW'(i))) begin
            count++;
          end
        end
        if (count != int'(users_q[p][i])) begin
          users_wrong = 1'b1;
        end
      end
      for (int s = 0; s < MissSlots; s++) begin
        if (slot_valid_q[s] && slot_q[s].need[p] && (users_q[p][slot_q[s].entry[p]] == '0)) begin
          slot_entry_dead = 1'b1;
        end
      end
    end
  end

  // order of samples into the queue and out of it
  assign order_head = order_q[order_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else if (cmd_all_clear_i) begin
      order_count_q <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (alloc_fire) begin
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (queue_miss_pop_i) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
      order_count_q <= order_count_q + (OrderW + 1)'(alloc_fire) - (OrderW + 1)'(queue_miss_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      order_q[order_wr_q] <= '{hit: !alloc_miss, slot: miss_queue_sample_o.slot};
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // line request port
  a_request_held :
  assert property (gather_dma_line_valid_o && !gather_dma_line_ready_i && !cmd_all_clear_i
                   |=> gather_dma_line_valid_o && $stable(
      {gather_dma_line_addr_o, gather_dma_line_beats_o, gather_dma_line_tag_o}
  ));

  a_request_for_live_entry :
  assert property (request_fire
                   |-> users_q[request_index[EntryW]][request_index[EntryW-1:0]] != '0);

  a_request_once :
  assert property (request_fire |-> !requested_q[request_index]);

  a_no_tag_reuse_on_bus :
  assert property (request_fire |-> !on_bus_q[request_index]);

  // A line is read only for pixels inside the image: one beat at x0 or x0 + 1, or both.
  a_request_inside_image :
  assert property (request_fire
                   |-> key_q[request_index[EntryW]][request_index[EntryW-1:0]].extent != '0
                   && gather_dma_line_beats_o
                   == (key_q[request_index[EntryW]][request_index[EntryW-1:0]].extent == 2'b11));

  a_request_known :
  assert property (gather_dma_line_valid_o |-> !$isunknown(
      {gather_dma_line_addr_o, gather_dma_line_beats_o, gather_dma_line_tag_o}
  ));

  // responses
  a_response_on_bus :
  assert property (dma_gather_line_valid_i |-> on_bus_q[beat_index]);

  a_response_once :
  assert property (dma_gather_line_valid_i |-> beats_due_q[beat_index][dma_gather_line_beat_i]);

  a_alloc_without_beats :
  assert property (dma_gather_line_valid_i
                   |-> !line_alloc[beat_index[EntryW]]
                   || (free_entry[beat_index[EntryW]] != beat_index[EntryW-1:0]));

  // line table
  a_one_entry_per_line :
  assert property (!duplicate_line);

  a_users_equal_slots :
  assert property (!users_wrong);

  a_slot_lines_live :
  assert property (!slot_entry_dead);

  for (genvar p = 0; p < LinePools; p++) begin : g_pool
    a_alloc_free_entry :
    assert property (line_alloc[p] |-> users_q[p][free_entry[p]] == '0);

    a_request_room :
    assert property (line_alloc[p] |-> request_space[p]);

    a_merge_or_alloc :
    assert property (!(line_alloc[p] && line_merge[p]));
  end

  // release
  a_pop_when_ready :
  assert property (queue_miss_pop_i |-> miss_queue_head_ready_o);

  a_pop_slot_valid :
  assert property (queue_miss_pop_i && !queue_miss_head_hit_i |-> slot_valid_q[queue_miss_head_slot_i]);

  a_release_held :
  assert property (queue_miss_pop_i && !queue_miss_head_hit_i
                   |-> (!head_slot.need[0] || held[0][head_slot.entry[0]])
                   && (!head_slot.need[1] || held[1][head_slot.entry[1]]));

  a_pop_in_order :
  assert property (queue_miss_pop_i |-> order_count_q != '0 && order_head.hit == queue_miss_head_hit_i
                   && (order_head.hit || order_head.slot == queue_miss_head_slot_i));

  a_slot_taken_free :
  assert property (alloc_fire && alloc_miss |-> !slot_valid_q[miss_queue_sample_o.slot]);

  // Both rows of a line pair share the column flags, as the first-pixel step of the key is
  // taken from either row.
  a_rows_share_columns :
  assert property (agen_gather_sample_valid_i && (|agen_gather_line_i.in_image[1:0])
                   && (|agen_gather_line_i.in_image[3:2])
                   |-> agen_gather_line_i.in_image[1:0] == agen_gather_line_i.in_image[3:2]);

  a_sample_held :
  assert property (agen_gather_sample_valid_i && !agen_gather_sample_ready_o && !cmd_all_clear_i
                   |=> agen_gather_sample_valid_i && $stable(
      agen_gather_sample_i
  ));

  // cases from the protocol models
  c_bypass :
  cover property (valid_q2 && free_q3 && |bypass);

  c_freed_match_dropped :
  cover property (valid_q3 && alloc_miss && |(new_line & alloc_matched));

  for (genvar p = 0; p < LinePools; p++) begin : g_cover
    c_merge_with_release :
    cover property (line_merge[p] && line_release[p] && (alloc_match[p] == head_slot.entry[p]));
  end

  c_slots_full :
  cover property (valid_q3 && alloc_miss && !free_slot_any);

  c_entries_full :
  cover property (valid_q3 && alloc_miss && |(new_line & ~free_entry_any));

  // a slot's line flags follow the line table
  for (genvar s = 0; s < MissSlots; s++) begin : g_slot_ready
    for (genvar p = 0; p < LinePools; p++) begin : g_pool
      a_slot_line_flag :
      assert property (slot_valid_q[s] |-> slot_line_ok_q[s][p]
          == (!slot_q[s].need[p] || held[p][slot_q[s].entry[p]]));
    end
  end

  // a drain allocates nothing and raises no new line read
  a_no_alloc_in_drain :
  assert property (cmd_all_abort_i |-> !(alloc_fire && alloc_miss) && line_alloc == '0);

  a_no_request_in_drain :
  assert property (cmd_all_abort_i && (!gather_dma_line_valid_o || gather_dma_line_ready_i)
      |=> !gather_dma_line_valid_o);

  // test plan bins
  logic                  line_overtakes;
  logic [    31:0]       line_sequence_q;
  logic [Tags-1:0][31:0] line_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_sequence_q <= '0;
    end else if (request_fire) begin
      line_sequence_q <= line_sequence_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_fire) begin
      line_order_q[request_index] <= line_sequence_q;
    end
  end

  always_comb begin
    line_overtakes = 1'b0;
    for (int t = 0; t < Tags; t++) begin
      if (on_bus_q[t] && (line_order_q[t] < line_order_q[beat_index])) begin
        line_overtakes = 1'b1;
      end
    end
  end

  c_slots_all_used :
  cover property (&slot_valid_q);

  c_line_merged :
  cover property (|line_merge);

  c_request_queue_full_even :
  cover property (!request_space[0]);

  c_request_queue_full_odd :
  cover property (!request_space[1]);

  c_line_out_of_order :
  cover property (dma_gather_line_valid_i && line_overtakes);

  // lines of each slot as named when it was taken, and the lines of the miss at the head
  kb_line_key_t [MissSlots-1:0][LinePools-1:0] slot_key_q;
  logic                                        slot_line_moved;
  logic                                        head_lines_home;

  always_ff @(posedge clk_i) begin
    if (alloc_fire && alloc_miss) begin
      slot_key_q[miss_queue_sample_o.slot[SlotW-1:0]] <= alloc_key;
    end
  end

  always_comb begin
    slot_line_moved = 1'b0;
    head_lines_home = 1'b1;
    for (int p = 0; p < LinePools; p++) begin
      for (int s = 0; s < MissSlots; s++) begin
        if (slot_valid_q[s] && slot_q[s].need[p]
            && (key_q[p][slot_q[s].entry[p]] != slot_key_q[s][p])) begin
          slot_line_moved = 1'b1;
        end
      end
      if (head_slot.need[p] && !(requested_q[p*PoolEntries+int'(head_slot.entry[p])]
          && !on_bus_q[p*PoolEntries+int'(head_slot.entry[p])])) begin
        head_lines_home = 1'b0;
      end
    end
  end

  a_beat_once :
  assert property (dma_gather_line_valid_i |-> !arrived_q[beat_index[EntryW]][beat_entry][beat_pixel]);

  a_slot_lines_kept :
  assert property (!slot_line_moved);

  a_ready_when_home :
  assert property (!queue_miss_head_hit_i && slot_valid_q[queue_miss_head_slot_i] && head_lines_home
                   |-> miss_queue_head_ready_o);

  for (genvar p = 0; p < LinePools; p++) begin : g_pool_formal
    a_users_no_wrap :
    assert property (line_merge[p] |-> users_q[p][alloc_match[p]] != '1);

    a_merge_same_line :
    assert property (alloc_fire && alloc_miss && alloc_need[p] && !new_line[p]
                     |-> key_q[p][alloc_match[p]] == alloc_key[p]);
  end

  // Attention points: every query of a COMPUTE walks the same levels in the same order, so
  // point k of every query carries the level fields that point k of the first query carried.
  // An ROI COMPUTE has one map, and its bins past w_r are one point each, so the point count
  // is that of the step's own query or bin.
  typedef struct packed {
    logic [LineAddrW-1:0] in_base;
    logic [StrideW-1:0]   row_stride;
    logic [StrideW-1:0]   group_stride;
    logic [GroupW-1:0]    group;
  } level_fields_t;

  localparam int unsigned PointIndexW = $clog2(AttnPointsMax);

  logic                              sample_fire;
  logic                              attn_fire;
  level_fields_t                     attn_fields;
  logic                              attn_first_query_q;
  logic          [  PointIndexW-1:0] attn_point_q;
  logic          [    PointIndexW:0] attn_points_q;
  level_fields_t [AttnPointsMax-1:0] attn_fields_q;
  logic          [    MissSlots-1:0] slot_attn_q;
  logic                              attn_alloc;
  logic                              attn_miss_seen_q;
  level_fields_t                     attn_miss_fields_q;
  logic          [  PointIndexW-1:0] attn_query_last_point_q;

  assign sample_fire = agen_gather_sample_valid_i && agen_gather_sample_ready_o && !cmd_all_clear_i;
  assign attn_fire = sample_fire && agen_gather_sample_i.tag.attn;
  assign attn_fields = '{
          in_base: agen_gather_line_i.in_base,
          row_stride: agen_gather_line_i.row_stride,
          group_stride: agen_gather_line_i.group_stride,
          group: agen_gather_line_i.group
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_first_query_q <= 1'b1;
      attn_point_q <= '0;
      attn_points_q <= '0;
    end else if (cmd_all_clear_i) begin
      attn_first_query_q <= 1'b1;
      attn_point_q <= '0;
      attn_points_q <= '0;
    end else if (attn_fire) begin
      if (agen_gather_sample_i.tag.instr_last) begin
        attn_first_query_q <= 1'b1;
        attn_point_q <= '0;
      end else if (agen_gather_sample_i.tag.point_last) begin
        attn_first_query_q <= 1'b0;
        attn_point_q <= '0;
      end else begin
        attn_point_q <= attn_point_q + 1'b1;
      end
      if (attn_first_query_q && agen_gather_sample_i.tag.point_last) begin
        attn_points_q <= (PointIndexW + 1)'(attn_point_q) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (attn_fire && attn_first_query_q) begin
      attn_fields_q[attn_point_q] <= attn_fields;
    end
    if (attn_fire) begin
      attn_query_last_point_q <= agen_gather_sample_i.tag.query_last_point;
    end
  end

  a_attn_fields_of_compute :
  assert property (attn_fire && !attn_first_query_q
                   |-> attn_fields == attn_fields_q[agen_gather_sample_i.tag.roi ? '0 : attn_point_q]);

  a_attn_points_of_compute :
  assert property (attn_fire && !attn_first_query_q && !agen_gather_sample_i.tag.roi
                   |-> ((PointIndexW + 1)'(attn_point_q) < attn_points_q)
                   && (agen_gather_sample_i.tag.point_last
                   == ((PointIndexW + 1)'(attn_point_q) + 1'b1 == attn_points_q)));

  a_attn_points_of_query :
  assert property (attn_fire
                   |-> (attn_point_q <= agen_gather_sample_i.tag.query_last_point)
                   && (agen_gather_sample_i.tag.point_last
                   == (attn_point_q == agen_gather_sample_i.tag.query_last_point)));

  a_attn_points_steady :
  assert property (attn_fire && (attn_point_q != '0)
                   |-> agen_gather_sample_i.tag.query_last_point == attn_query_last_point_q);

  a_attn_compute_ends_query :
  assert property (attn_fire && agen_gather_sample_i.tag.instr_last
                   |-> agen_gather_sample_i.tag.point_last);

  a_attn_points_in_range :
  assert property (attn_fire && attn_first_query_q
                   |-> agen_gather_sample_i.tag.point_last || (attn_point_q != '1));

  // attention misses in the slots
  assign attn_alloc = alloc_fire && alloc_miss && miss_queue_sample_o.tag.attn;

  always_ff @(posedge clk_i) begin
    if (alloc_fire && alloc_miss) begin
      slot_attn_q[miss_queue_sample_o.slot[SlotW-1:0]] <= miss_queue_sample_o.tag.attn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_miss_seen_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      attn_miss_seen_q <= 1'b0;
    end else if (attn_fire && !agen_gather_sample_i.hit) begin
      attn_miss_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (attn_fire && !agen_gather_sample_i.hit) begin
      attn_miss_fields_q <= attn_fields;
    end
  end

  c_attn_miss :
  cover property (attn_alloc);

  c_attn_miss_two_lines :
  cover property (attn_alloc && (&alloc_need));

  c_attn_miss_last_point :
  cover property (attn_alloc && miss_queue_sample_o.tag.point_last);

  c_roi_miss :
  cover property (attn_alloc && miss_queue_sample_o.tag.roi);

  c_roi_bins_of_two_sizes :
  cover property (attn_fire && agen_gather_sample_i.tag.roi && !attn_first_query_q
                  && (agen_gather_sample_i.tag.query_last_point != attn_query_last_point_q));

  c_attn_miss_merged :
  cover property (attn_alloc && |(alloc_need & ~new_line));

  c_attn_miss_level_change :
  cover property (attn_fire && !agen_gather_sample_i.hit && attn_miss_seen_q
                  && (attn_fields.group == attn_miss_fields_q.group)
                  && (attn_fields.in_base != attn_miss_fields_q.in_base)
                  && (attn_fields.row_stride != attn_miss_fields_q.row_stride)
                  && (attn_fields.group_stride != attn_miss_fields_q.group_stride));

  c_attn_slots_all_used :
  cover property ((&slot_valid_q) && (&slot_attn_q));

  // a miss shares a line in the cycle in which the line's last beat is written
  logic [LinePools-1:0]             merge_on_beat;
  logic [LinePools-1:0]             merge_on_beat_q;
  logic [LinePools-1:0][EntryW-1:0] merge_entry_q;

  for (genvar p = 0; p < LinePools; p++) begin : g_merge_on_beat
    assign merge_on_beat[p] = line_merge[p] && !held[p][alloc_match[p]] && dma_gather_line_valid_i
        && (dma_gather_line_tag_i == {1'(p), alloc_match[p]});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_on_beat_q <= '0;
    end else if (cmd_all_clear_i) begin
      merge_on_beat_q <= '0;
    end else begin
      merge_on_beat_q <= merge_on_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    merge_entry_q <= alloc_match;
  end

  for (genvar p = 0; p < LinePools; p++) begin : g_merge_last_beat
    c_merge_with_last_beat :
    cover property (merge_on_beat_q[p] && held[p][merge_entry_q[p]]);
  end

endmodule
