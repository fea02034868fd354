module kb_dma_rd_gen
  import kb_pkg::*;
  import kb_dma_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                cmd_all_clear_i,
    input  logic                                drain_i,
    input  logic                                run_i,
    input  logic                                load_valid_i,
    input  kb_load_t                            load_i,
    output logic                                load_ready_o,
    output logic                                burst_valid_o,
    output kb_dma_load_burst_t                  burst_o,
    input  logic                                burst_ready_i,
    input  logic               [SplitSlots-1:0] split_free_i,
    input  logic                                complete_i,
    input  logic               [ LoadSlotW-1:0] complete_slot_i,
    output kb_dma_slot_map_t   [ LoadSlots-1:0] slot_map_o,
    output logic                                load_done_o,
    output logic                                busy_o
);

  localparam int unsigned RingW = LoadSlotW + 1;

  logic                              walk_clear;
  logic                              walk_box_ready;
  logic                              walk_valid;
  kb_dma_burst_t                     walk_burst;
  logic                              walk_ready;
  logic                              walk_busy;
  logic                              accept;
  logic                              issue;

  // slot ring, in acceptance order
  logic             [     RingW-1:0] head_q;
  logic             [     RingW-1:0] tail_q;
  logic                              ring_full;
  logic                              ring_empty;
  logic             [ LoadSlots-1:0] issued_q;
  logic             [LoadCountW-1:0] outstanding_q  [LoadSlots];
  kb_dma_slot_map_t [ LoadSlots-1:0] slot_map_q;
  logic             [ LoadSlotW-1:0] head_slot;
  logic             [ LoadSlotW-1:0] tail_slot;
  logic                              retire;
  logic                              done_q;
  kb_dst_e                           burst_dst;
  logic             [           3:0] burst_low;

  assign walk_clear = cmd_all_clear_i || drain_i;
  assign head_slot = head_q[LoadSlotW-1:0];
  assign tail_slot = tail_q[LoadSlotW-1:0];
  assign ring_empty = (head_q == tail_q);
  assign ring_full = (head_q == {~tail_q[RingW-1], tail_q[LoadSlotW-1:0]});

  assign load_ready_o = run_i && !drain_i && walk_box_ready && !ring_full;
  assign accept = load_valid_i && load_ready_o;

  kb_dma_walk #(
      .Elements(1'b1)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (walk_clear),
      .box_valid_i  (load_valid_i && run_i && !drain_i && !ring_full),
      .box_i        (load_i.box),
      .box_tag_i    (tail_slot),
      .box_ready_o  (walk_box_ready),
      .split_free_i (split_free_i),
      .burst_valid_o(walk_valid),
      .burst_o      (walk_burst),
      .burst_ready_i(walk_ready),
      .busy_o       (walk_busy)
  );

  // empty boxes end in the walker
  assign burst_valid_o = walk_valid && !walk_burst.empty;
  assign walk_ready = burst_ready_i || walk_burst.empty;
  assign issue = walk_valid && walk_ready;

  // weight units pair up by the parity of the unit address
  assign burst_dst = slot_map_q[walk_burst.tag].map.dst;
  assign burst_low = {
    slot_map_q[walk_burst.tag].map.word_base[0],
    slot_map_q[walk_burst.tag].map.word_stride1[0],
    slot_map_q[walk_burst.tag].map.word_stride2[0],
    slot_map_q[walk_burst.tag].map.word_stride3[0]
  };

  always_comb begin
    burst_o = '0;
    burst_o.burst = walk_burst;
    burst_o.wide = (burst_dst == DstWgt);
    burst_o.parity = burst_low[3] ^ (walk_burst.i1[0] & burst_low[2])
        ^ (walk_burst.i2[0] & burst_low[1]) ^ (walk_burst.i3[0] & burst_low[0]);
  end

  // ring pointers
  assign retire = !ring_empty && issued_q[head_slot] && (outstanding_q[head_slot] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else if (cmd_all_clear_i || drain_i) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_map_q[tail_slot].map <= load_i.map;
      slot_map_q[tail_slot].group_dim <= load_i.box.group_dim;
    end
  end

  // bursts out per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      for (int s = 0; s < LoadSlots; s++) begin
        outstanding_q[s] <= '0;
      end
    end else if (cmd_all_clear_i || drain_i) begin
      issued_q <= '0;
      for (int s = 0; s < LoadSlots; s++) begin
        outstanding_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < LoadSlots; s++) begin
        if (accept && (tail_slot == LoadSlotW'(s))) begin
          issued_q[s] <= 1'b0;
        end else if (issue && walk_burst.box_last && (walk_burst.tag == LoadSlotW'(s))) begin
          issued_q[s] <= 1'b1;
        end
        if (accept && (tail_slot == LoadSlotW'(s))) begin
          outstanding_q[s] <= '0;
        end else begin
          outstanding_q[s] <= outstanding_q[s]
              + LoadCountW'(issue && !walk_burst.empty && (walk_burst.tag == LoadSlotW'(s)))
              - LoadCountW'(complete_i && (complete_slot_i == LoadSlotW'(s)));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= retire && !cmd_all_clear_i && !drain_i;
    end
  end

  assign slot_map_o = slot_map_q;
  assign load_done_o = done_q && !drain_i;
  assign busy_o = walk_busy || !ring_empty;

endmodule
