module fv_gather_miss
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           cmd_all_clear_i,
    input logic                           agen_gather_sample_valid_i,
    input kb_sample_t                     agen_gather_sample_i,
    input kb_gather_line_t                agen_gather_line_i,
    input logic                           miss_queue_sample_ready_i,
    input logic                           queue_pop_i,
    input logic                           gather_dma_line_ready_i,
    input logic                           dma_gather_line_valid_i,
    input logic            [LineTagW-1:0] dma_gather_line_tag_i,
    input logic                           dma_gather_line_beat_i,
    input logic            [ActWordW-1:0] dma_gather_line_data_i
);

  localparam int unsigned Tags = LinePools * PoolEntries;
  localparam int unsigned QueueDepth = MissSlots + 2;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic             hit;
    logic [SlotW-1:0] slot;
  } order_t;

  logic                                          agen_gather_sample_ready;
  logic                                          miss_queue_sample_valid;
  kb_sample_t                                    miss_queue_sample;
  logic                                          miss_queue_head_ready;
  logic         [            3:0][ ActWordW-1:0] miss_gather_rd_data;
  logic                                          gather_dma_line_valid;
  logic         [   AxiAddrW-1:0]                gather_dma_line_addr;
  logic                                          gather_dma_line_beats;
  logic         [   LineTagW-1:0]                gather_dma_line_tag;

  logic                                          init_q = 1'b1;
  logic                                          request_fire;
  logic         [       Tags-1:0]                requested_q;
  logic         [       Tags-1:0]                on_bus_q;
  logic         [       Tags-1:0][          1:0] beats_due_q;
  kb_line_key_t [  MissSlots-1:0][LinePools-1:0] slot_key_q;

  // the sample queue after the engine, hits and misses in order
  order_t       [ QueueDepth-1:0]                queue_q;
  logic         [     QueueW-1:0]                queue_rd_q;
  logic         [     QueueW-1:0]                queue_wr_q;
  logic         [QueueCountW-1:0]                queue_count_q;
  order_t                                        queue_head;
  logic                                          queue_head_valid;
  logic                                          queue_pop;

  logic                                          duplicate_line;
  logic                                          users_wrong;
  logic                                          slot_line_wrong;
  logic                                          alloc_key_wrong;
  logic                                          head_lines_home;
  logic         [  LinePools-1:0][     EntryW:0] head_tag;

  kb_gather_miss u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .cmd_all_abort_i           (cmd_all_abort_i),
      .agen_gather_sample_valid_i(agen_gather_sample_valid_i),
      .agen_gather_sample_i      (agen_gather_sample_i),
      .agen_gather_line_i        (agen_gather_line_i),
      .agen_gather_sample_ready_o(agen_gather_sample_ready),
      .miss_queue_sample_valid_o (miss_queue_sample_valid),
      .miss_queue_sample_o       (miss_queue_sample),
      .miss_queue_sample_ready_i (miss_queue_sample_ready_i),
      .queue_miss_head_hit_i     (queue_head.hit),
      .queue_miss_head_slot_i    (queue_head.slot),
      .miss_queue_head_ready_o   (miss_queue_head_ready),
      .queue_miss_pop_i          (queue_pop),
      .miss_gather_rd_data_o     (miss_gather_rd_data),
      .gather_dma_line_valid_o   (gather_dma_line_valid),
      .gather_dma_line_addr_o    (gather_dma_line_addr),
      .gather_dma_line_beats_o   (gather_dma_line_beats),
      .gather_dma_line_tag_o     (gather_dma_line_tag),
      .gather_dma_line_ready_i   (gather_dma_line_ready_i),
      .dma_gather_line_valid_i   (dma_gather_line_valid_i),
      .dma_gather_line_tag_i     (dma_gather_line_tag_i),
      .dma_gather_line_beat_i    (dma_gather_line_beat_i),
      .dma_gather_line_data_i    (dma_gather_line_data_i)
  );

  assign request_fire = gather_dma_line_valid && gather_dma_line_ready_i;
  assign queue_head = queue_q[queue_rd_q];
  assign queue_head_valid = (queue_count_q != '0);
  assign queue_pop = queue_pop_i && queue_head_valid && miss_queue_head_ready;

  // reset in the first cycle
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The DMA returns each beat of a requested line once, and a clear comes only when no
  // line read is on the bus. The queue takes a sample only with room. A corner is valid
  // only inside the image, as the address generator masks it.
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (!agen_gather_sample_valid_i
          || ((agen_gather_sample_i.corner_valid & ~agen_gather_line_i.in_image) == '0));
      assume (!dma_gather_line_valid_i
          || beats_due_q[dma_gather_line_tag_i][dma_gather_line_beat_i]);
      assume (!cmd_all_clear_i || (on_bus_q == '0));
      assume (!miss_queue_sample_ready_i || (queue_count_q < QueueCountW'(QueueDepth)));
    end
  end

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
        if (u_dut.line_alloc[p]) begin
          requested_q[p*PoolEntries+int'(u_dut.free_entry[p])] <= 1'b0;
        end
      end
      if (request_fire) begin
        requested_q[gather_dma_line_tag] <= 1'b1;
        on_bus_q[gather_dma_line_tag] <= 1'b1;
        beats_due_q[gather_dma_line_tag] <= gather_dma_line_beats ? 2'b11 : 2'b01;
      end
      if (dma_gather_line_valid_i) begin
        beats_due_q[dma_gather_line_tag_i][dma_gather_line_beat_i] <= 1'b0;
        if ((beats_due_q[dma_gather_line_tag_i] & ~(2'b01 << dma_gather_line_beat_i)) == 2'b00)
        begin
          on_bus_q[dma_gather_line_tag_i] <= 1'b0;
        end
      end
    end
  end

  // sample queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      queue_count_q <= '0;
    end else if (cmd_all_clear_i) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (u_dut.alloc_fire) begin
        queue_wr_q <= (queue_wr_q == QueueW'(QueueDepth - 1)) ? '0 : queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= (queue_rd_q == QueueW'(QueueDepth - 1)) ? '0 : queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountW'(u_dut.alloc_fire) - QueueCountW'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.alloc_fire) begin
      queue_q[queue_wr_q] <= '{hit: !u_dut.alloc_miss, slot: SlotW'(miss_queue_sample.slot)};
    end
  end

  // lines named by each slot when it was taken
  always_ff @(posedge clk_i) begin
    if (u_dut.alloc_fire && u_dut.alloc_miss) begin
      slot_key_q[u_dut.free_slot] <= u_dut.alloc_q3.line.key;
    end
  end

  // table consistency
  always_comb begin
    duplicate_line = 1'b0;
    users_wrong = 1'b0;
    slot_line_wrong = 1'b0;
    alloc_key_wrong = 1'b0;
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        int unsigned count;
        for (int j = i + 1; j < PoolEntries; j++) begin
          if ((u_dut.users_q[p][i] != '0) && (u_dut.users_q[p][j] != '0)
              && (u_dut.key_q[p][i] == u_dut.key_q[p][j])) begin
            duplicate_line = 1'b1;
          end
        end
        count = 0;
        for (int s = 0; s < MissSlots; s++) begin
          if (u_dut.slot_valid_q[s] && u_dut.slot_q[s].need[p]
              && (u_dut.slot_q[s].entry[p] == EntryW'(i))) begin
            count++;
          end
        end
        if (count != int'(u_dut.users_q[p][i])) begin
          users_wrong = 1'b1;
        end
      end
      for (int s = 0; s < MissSlots; s++) begin
        if (u_dut.slot_valid_q[s] && u_dut.slot_q[s].need[p]
            && (u_dut.key_q[p][u_dut.slot_q[s].entry[p]] != slot_key_q[s][p])) begin
          slot_line_wrong = 1'b1;
        end
      end
      if (u_dut.alloc_fire && u_dut.alloc_miss && u_dut.alloc_q3.line.need[p]
          && !u_dut.new_line[p]
          && (u_dut.key_q[p][u_dut.alloc_q3.match[p]] != u_dut.alloc_q3.line.key[p])) begin
        alloc_key_wrong = 1'b1;
      end
    end
  end

  // every line of the miss at the head has returned its last beat
  always_comb begin
    head_lines_home = 1'b1;
    for (int p = 0; p < LinePools; p++) begin
      head_tag[p] = {p[0], u_dut.head_slot.entry[p]};
      if (u_dut.head_slot.need[p] && !(requested_q[head_tag[p]] && !on_bus_q[head_tag[p]])) begin
        head_lines_home = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // line requests and beats
      a_request_once : assert (!request_fire || !requested_q[gather_dma_line_tag]);
      a_request_live :
      assert (!request_fire
          || (u_dut.users_q[gather_dma_line_tag[EntryW]][gather_dma_line_tag[EntryW-1:0]] != '0));
      a_no_tag_reuse_on_bus : assert (!request_fire || !on_bus_q[gather_dma_line_tag]);
      a_beat_once :
      assert (!dma_gather_line_valid_i
          || !u_dut.arrived_q[dma_gather_line_tag_i[EntryW]][u_dut.beat_entry][u_dut.beat_pixel]);
      // line table and slots
      a_one_entry_per_line : assert (!duplicate_line);
      a_users_equal_slots : assert (!users_wrong);
      a_merge_same_line : assert (!alloc_key_wrong);
      a_slot_lines_kept : assert (!slot_line_wrong);
      a_slot_taken_free :
      assert (!(u_dut.alloc_fire && u_dut.alloc_miss) || !u_dut.slot_valid_q[u_dut.free_slot]);

      // release, in order, and from the cycle after the last beat of its lines
      a_pop_slot_valid :
      assert (!queue_pop || queue_head.hit || u_dut.slot_valid_q[queue_head.slot]);
      a_release_held :
      assert (!queue_pop || queue_head.hit || (head_lines_home
          && (!u_dut.head_slot.need[0] || u_dut.held[0][u_dut.head_slot.entry[0]])
          && (!u_dut.head_slot.need[1] || u_dut.held[1][u_dut.head_slot.entry[1]])));
      a_ready_when_home :
      assert (!(queue_head_valid && !queue_head.hit && head_lines_home) || miss_queue_head_ready);
    end
  end

  for (genvar p = 0; p < LinePools; p++) begin : g_pool
    always_ff @(posedge clk_i) begin
      if (!init_q) begin
        a_alloc_free :
        assert (!u_dut.line_alloc[p] || (u_dut.users_q[p][u_dut.free_entry[p]] == '0));
        a_alloc_not_on_bus :
        assert (!u_dut.line_alloc[p] || !on_bus_q[{p[0], u_dut.free_entry[p]}]);
        a_request_room : assert (!u_dut.line_alloc[p] || u_dut.request_space[p]);
        a_users_no_wrap :
        assert (!u_dut.line_merge[p] || (u_dut.users_q[p][u_dut.alloc_q3.match[p]] != '1));
      end
    end
  end

  // auxiliary invariants, which the induction needs
  logic aux_tag_wrong;
  logic aux_request_wrong;
  logic aux_queue_wrong;
  logic aux_match_wrong;
  logic aux_count_wrong;

  // pixel that a beat writes, as the engine picks it
  function automatic logic pixel_of(logic beat, logic [LinePixels-1:0] extent);
    return (extent == 2'b10) || beat;
  endfunction

  always_comb begin
    aux_tag_wrong = 1'b0;
    for (int p = 0; p < LinePools; p++) begin
      for (int i = 0; i < PoolEntries; i++) begin
        int t;
        logic [LinePixels-1:0] extent;
        logic [LinePixels-1:0] arrived;
        t = p * PoolEntries + i;
        extent = u_dut.key_q[p][i].extent;
        arrived = u_dut.arrived_q[p][i];
        if ((beats_due_q[t] != '0) != on_bus_q[t]) aux_tag_wrong = 1'b1;
        if (on_bus_q[t] && !requested_q[t]) aux_tag_wrong = 1'b1;
        if (requested_q[t] && (u_dut.users_q[p][i] == '0) && on_bus_q[t]) aux_tag_wrong = 1'b1;
        if (on_bus_q[t] && (u_dut.users_q[p][i] == '0)) aux_tag_wrong = 1'b1;
        for (int b = 0; b < 2; b++) begin
          if (beats_due_q[t][b] && arrived[pixel_of(b[0], extent)]) aux_tag_wrong = 1'b1;
        end
        if ((u_dut.users_q[p][i] != '0) && (extent == '0)) aux_tag_wrong = 1'b1;
        if (on_bus_q[t] && (extent != 2'b11) && beats_due_q[t][1]) aux_tag_wrong = 1'b1;
        if (on_bus_q[t] && (((arrived | ~extent) | {beats_due_q[t][1] || (beats_due_q[t][0] && extent == 2'b10),
            beats_due_q[t][0] && extent != 2'b10}) != 2'b11))
          aux_tag_wrong = 1'b1;
        if ((u_dut.users_q[p][i] != '0) && requested_q[t] && !on_bus_q[t]
            && ((arrived | ~extent) != 2'b11))
          aux_tag_wrong = 1'b1;
        if ((u_dut.users_q[p][i] != '0) && !requested_q[t] && (arrived != '0)) aux_tag_wrong = 1'b1;
      end
    end
  end

  // every live line not yet requested waits once in its pool's request FIFO, the pick register
  // or the request register
  always_comb begin
    aux_request_wrong = 1'b0;
    for (int p = 0; p < LinePools; p++) begin
      int waiting;
      int queued;
      waiting = 0;
      for (int i = 0; i < PoolEntries; i++) begin
        if ((u_dut.users_q[p][i] != '0) && !requested_q[p*PoolEntries+i]) waiting++;
      end
      queued = int'(u_dut.request_count[p]);
      if (u_dut.request_valid_q && (u_dut.request_tag_q[EntryW] == p[0])) queued++;
      if (u_dut.pick_valid_q && (u_dut.pick_tag_q[EntryW] == p[0])) queued++;
      if (waiting != queued) aux_request_wrong = 1'b1;
    end
    if (u_dut.request_valid_q && ((u_dut.users_q[u_dut.request_tag_q[EntryW]][u_dut.request_tag_q[EntryW-1:0]] == '0)
        || requested_q[u_dut.request_tag_q]))
      aux_request_wrong = 1'b1;
    if (u_dut.pick_valid_q && ((u_dut.users_q[u_dut.pick_tag_q[EntryW]][u_dut.pick_tag_q[EntryW-1:0]] == '0)
        || requested_q[u_dut.pick_tag_q]))
      aux_request_wrong = 1'b1;
    if (u_dut.pick_valid_q && u_dut.request_valid_q && (u_dut.pick_tag_q == u_dut.request_tag_q))
      aux_request_wrong = 1'b1;
    if (u_dut.request_valid_q && (u_dut.request_beats_q
        != (u_dut.key_q[u_dut.request_tag_q[EntryW]][u_dut.request_tag_q[EntryW-1:0]].extent == 2'b11)))
      aux_request_wrong = 1'b1;
    for (int k = 0; k < PoolEntries; k++) begin
      for (int m = k + 1; m < PoolEntries; m++) begin
        if ((m < int'(u_dut.request_count[0])) && (u_dut.g_request[0].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[0].u_request_fifo.g_flops.rd_ptr_q + k)]
            == u_dut.g_request[0].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[0].u_request_fifo.g_flops.rd_ptr_q + m)]))
          aux_request_wrong = 1'b1;
        if ((m < int'(u_dut.request_count[1])) && (u_dut.g_request[1].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[1].u_request_fifo.g_flops.rd_ptr_q + k)]
            == u_dut.g_request[1].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[1].u_request_fifo.g_flops.rd_ptr_q + m)]))
          aux_request_wrong = 1'b1;
      end
      if (k < int'(u_dut.request_count[0])) begin
        logic [EntryW-1:0] e;
        e = u_dut.g_request[0].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[0].u_request_fifo.g_flops.rd_ptr_q + k)];
        if ((u_dut.users_q[0][e] == '0) || requested_q[e]) aux_request_wrong = 1'b1;
        if (u_dut.request_valid_q && (u_dut.request_tag_q == {1'b0, e})) aux_request_wrong = 1'b1;
        if (u_dut.pick_valid_q && (u_dut.pick_tag_q == {1'b0, e})) aux_request_wrong = 1'b1;
      end
      if (k < int'(u_dut.request_count[1])) begin
        logic [EntryW-1:0] e;
        e = u_dut.g_request[1].u_request_fifo.g_flops.mem_q[EntryW'(u_dut.g_request[1].u_request_fifo.g_flops.rd_ptr_q + k)];
        if ((u_dut.users_q[1][e] == '0) || requested_q[PoolEntries+int'(e)])
          aux_request_wrong = 1'b1;
        if (u_dut.request_valid_q && (u_dut.request_tag_q == {1'b1, e})) aux_request_wrong = 1'b1;
        if (u_dut.pick_valid_q && (u_dut.pick_tag_q == {1'b1, e})) aux_request_wrong = 1'b1;
      end
    end
  end

  // queued misses name valid slots, once each, every valid slot is queued, and the pointers agree
  always_comb begin
    int misses;
    aux_queue_wrong = 1'b0;
    aux_count_wrong = 1'b0;
    misses = 0;
    for (int k = 0; k < QueueDepth; k++) begin
      int a;
      a = (int'(queue_rd_q) + k) % QueueDepth;
      if (k < int'(queue_count_q) && !queue_q[a].hit) begin
        misses++;
        if (!u_dut.slot_valid_q[queue_q[a].slot]) aux_queue_wrong = 1'b1;
        for (int m = k + 1; m < QueueDepth; m++) begin
          int b;
          b = (int'(queue_rd_q) + m) % QueueDepth;
          if (m < int'(queue_count_q) && !queue_q[b].hit && (queue_q[b].slot == queue_q[a].slot))
            aux_queue_wrong = 1'b1;
        end
      end
    end
    if (misses != $countones(u_dut.slot_valid_q)) aux_queue_wrong = 1'b1;
    for (int q = 0; q < MissSlots; q++) begin
      for (int p = 0; p < LinePools; p++) begin
        if (u_dut.slot_valid_q[q] && (u_dut.slot_line_ok_q[q][p]
            != (!u_dut.slot_q[q].need[p] || u_dut.held[p][u_dut.slot_q[q].entry[p]])))
          aux_queue_wrong = 1'b1;
      end
    end
    if ((int'(queue_rd_q) >= QueueDepth) || (int'(queue_wr_q) >= QueueDepth)
        || (int'(queue_count_q) > QueueDepth)
        || (int'(queue_wr_q) != (int'(queue_rd_q) + int'(queue_count_q)) % QueueDepth))
      aux_queue_wrong = 1'b1;
    for (int p = 0; p < LinePools; p++) begin
      if (int'(u_dut.request_count[p]) > PoolEntries) aux_count_wrong = 1'b1;
    end
    if (u_dut.g_request[0].u_request_fifo.g_flops.wr_ptr_q != EntryW'(u_dut.g_request[0].u_request_fifo.g_flops.rd_ptr_q + u_dut.request_count[0]))
      aux_queue_wrong = 1'b1;
    if (u_dut.g_request[1].u_request_fifo.g_flops.wr_ptr_q != EntryW'(u_dut.g_request[1].u_request_fifo.g_flops.rd_ptr_q + u_dut.request_count[1]))
      aux_queue_wrong = 1'b1;
  end

  // a registered match on a live entry names the same line, and a needed line lies in the image
  always_comb begin
    aux_match_wrong = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (u_dut.valid_q1 && u_dut.product_q1.need_row[r] && (u_dut.product_q1.extent_row[r] == '0))
        aux_match_wrong = 1'b1;
    end
    for (int p = 0; p < LinePools; p++) begin
      if (u_dut.valid_q2 && u_dut.lookup_q2.need[p] && (u_dut.lookup_q2.key[p].extent == '0))
        aux_match_wrong = 1'b1;
      if (u_dut.valid_q3 && u_dut.alloc_q3.line.need[p] && (u_dut.alloc_q3.line.key[p].extent == '0))
        aux_match_wrong = 1'b1;
      for (int i = 0; i < PoolEntries; i++) begin
        if (u_dut.valid_q3 && u_dut.alloc_q3.line.need[p] && !u_dut.entry_live[p]
            && (u_dut.users_q[p][i] != '0) && (u_dut.key_q[p][i] == u_dut.alloc_q3.line.key[p]))
          aux_match_wrong = 1'b1;
      end
    end
    for (int p = 0; p < LinePools; p++) begin
      if (u_dut.valid_q3 && u_dut.alloc_q3.matched[p] && (u_dut.users_q[p][u_dut.alloc_q3.match[p]] != '0)
          && (u_dut.key_q[p][u_dut.alloc_q3.match[p]] != u_dut.alloc_q3.line.key[p]))
        aux_match_wrong = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_aux_tags : assert (!aux_tag_wrong);
      a_aux_requests : assert (!aux_request_wrong);
      a_aux_queue : assert (!aux_queue_wrong);
      a_aux_pipeline : assert (!aux_match_wrong);
      a_aux_request_count : assert (!aux_count_wrong);
    end
  end

endmodule
