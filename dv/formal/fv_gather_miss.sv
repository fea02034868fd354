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
  order_t                                        queue_q                  [QueueDepth];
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

endmodule
