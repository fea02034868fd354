module kb_gather
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         cmd_all_clear_i,
    input  logic                                         cmd_all_abort_i,
    input  logic                                         agen_gather_sample_valid_i,
    input  kb_sample_t                                   agen_gather_sample_i,
    input  kb_gather_line_t                              agen_gather_line_i,
    output logic                                         agen_gather_sample_ready_o,
    output logic                                         gather_spad_rd_valid_o,
    output logic                                         gather_spad_rd_buffer_o,
    output kb_act_lane_t    [         3:0]               gather_spad_rd_lane_o,
    input  logic            [         3:0][ActWordW-1:0] spad_gather_rd_data_i,
    output logic                                         gather_interp_frac_valid_o,
    output kb_blend_frac_t                               gather_interp_frac_o,
    output logic                                         gather_interp_valid_o,
    output kb_blend_in_t                                 gather_interp_o,
    input  logic                                         seq_gather_wgt_ready_i,
    output logic                                         gather_seq_pass_pop_o,
    output logic                                         gather_cmd_a_free_o,
    output logic                                         gather_cmd_a_free_buffer_o,
    output logic                                         gather_dma_line_valid_o,
    output logic            [AxiAddrW-1:0]               gather_dma_line_addr_o,
    output logic                                         gather_dma_line_beats_o,
    output logic            [         5:0]               gather_dma_line_tag_o,
    input  logic                                         gather_dma_line_ready_i,
    input  logic                                         dma_gather_line_valid_i,
    input  logic            [         5:0]               dma_gather_line_tag_i,
    input  logic                                         dma_gather_line_beat_i,
    input  logic            [ActWordW-1:0]               dma_gather_line_data_i,
    output kb_stall_t                                    gather_host_stall_o
);

  // The queue must cover the memory latency that misses will add, so the walker keeps
  // running ahead of the array while a miss waits.
  localparam int unsigned SampleQueueDepth = 512;
  localparam int unsigned SampleCountW = $clog2(SampleQueueDepth + 1);

  typedef struct packed {
    kb_step_tag_t     tag;
    logic             hit;
    logic [3:0]       corner_valid;
    logic [FracW-1:0] frac_y;
    logic [FracW-1:0] frac_x;
    logic [7:0]       mask;
    logic             mask_en;
    logic             integer_pos;
    logic             int4;
    logic             pad;
    logic [7:0]       pad_value;
  } gather_read_t;

  kb_sample_t                                    head;
  logic                                          head_valid;
  logic         [SampleCountW-1:0]               queue_count;

  logic                                          miss_queue_valid;
  kb_sample_t                                    miss_queue_sample;
  logic                                          miss_queue_ready;
  logic                                          miss_head_ready;
  logic         [             3:0][ActWordW-1:0] line_rd_data;

  logic                                          pop;
  logic                                          spad_read;
  logic                                          hazard_ok;
  logic                                          weights_ok;
  kb_stall_t                                     stall;

  logic                                          access_valid_q;
  gather_read_t                                  access_q;
  gather_read_t                                  read_d;
  logic                                          read_valid_q;
  gather_read_t                                  read_q;

  // line lookup, miss slots and line reads in front of the queue
  kb_gather_miss u_miss (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .cmd_all_abort_i           (cmd_all_abort_i),
      .agen_gather_sample_valid_i(agen_gather_sample_valid_i),
      .agen_gather_sample_i      (agen_gather_sample_i),
      .agen_gather_line_i        (agen_gather_line_i),
      .agen_gather_sample_ready_o(agen_gather_sample_ready_o),
      .miss_queue_sample_valid_o (miss_queue_valid),
      .miss_queue_sample_o       (miss_queue_sample),
      .miss_queue_sample_ready_i (miss_queue_ready),
      .queue_miss_head_hit_i     (head.hit),
      .queue_miss_head_slot_i    (head.slot),
      .miss_queue_head_ready_o   (miss_head_ready),
      .queue_miss_pop_i          (pop),
      .miss_gather_rd_data_o     (line_rd_data),
      .gather_dma_line_valid_o   (gather_dma_line_valid_o),
      .gather_dma_line_addr_o    (gather_dma_line_addr_o),
      .gather_dma_line_beats_o   (gather_dma_line_beats_o),
      .gather_dma_line_tag_o     (gather_dma_line_tag_o),
      .gather_dma_line_ready_i   (gather_dma_line_ready_i),
      .dma_gather_line_valid_i   (dma_gather_line_valid_i),
      .dma_gather_line_tag_i     (dma_gather_line_tag_i),
      .dma_gather_line_beat_i    (dma_gather_line_beat_i),
      .dma_gather_line_data_i    (dma_gather_line_data_i)
  );

  // sample queue
  kb_fifo #(
      .T    (kb_sample_t),
      .Depth(SampleQueueDepth)
  ) u_sample_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (cmd_all_clear_i),
      .in_valid_i (miss_queue_valid),
      .in_ready_o (miss_queue_ready),
      .in_data_i  (miss_queue_sample),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // Everything after the pop runs at fixed latency, so this is the last place where a
  // bubble for the accumulator can be added.
  kb_acc_hazard u_acc_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_all_clear_i(cmd_all_clear_i),
      .head_tag_i     (head.tag),
      .head_clear_o   (hazard_ok),
      .head_issue_i   (pop)
  );

  assign weights_ok = !head.tag.pass_start || seq_gather_wgt_ready_i;
  assign pop = head_valid && miss_head_ready && hazard_ok && weights_ok && !cmd_all_clear_i;

  // why the head stayed, in the order of the stall counters
  always_comb begin
    stall = '0;
    if (!pop) begin
      if (!head_valid || cmd_all_clear_i) begin
        stall.empty = 1'b1;
      end else if (!miss_head_ready) begin
        stall.miss = 1'b1;
      end else if (!weights_ok) begin
        stall.weight = 1'b1;
      end else begin
        stall.hazard = 1'b1;
      end
    end
  end

  assign gather_host_stall_o = stall;

  assign gather_seq_pass_pop_o = pop && head.tag.pass_start;

  // Scratchpad read of a popped hit. Misses read the line RAM, and replay steps and attention or
  // ROI samples with every corner outside the map read nothing.
  assign spad_read = pop && head.hit && !head.pad && (head.corner_valid != '0);
  assign gather_spad_rd_valid_o = spad_read;
  assign gather_spad_rd_buffer_o = head.tag.a_buffer;

  always_comb begin
    for (int unsigned l = 0; l < 4; l++) begin
      gather_spad_rd_lane_o[l] = head.lane[l];
      gather_spad_rd_lane_o[l].en = head.lane[l].en && spad_read;
    end
  end

  always_comb begin
    read_d.tag = head.tag;
    read_d.hit = head.hit;
    read_d.corner_valid = head.corner_valid;
    read_d.frac_y = head.frac_y;
    read_d.frac_x = head.frac_x;
    read_d.mask = head.mask;
    read_d.mask_en = head.mask_en;
    read_d.integer_pos = head.integer_pos;
    read_d.int4 = head.int4;
    read_d.pad = head.pad;
    read_d.pad_value = head.pad_value;
  end

  // The access stage holds a step while the scratchpad or the line RAM reads its corners, and
  // the read stage while the corner words arrive, two cycles after the pop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      read_valid_q   <= 1'b0;
    end else if (cmd_all_clear_i) begin
      access_valid_q <= 1'b0;
      read_valid_q   <= 1'b0;
    end else begin
      access_valid_q <= pop;
      read_valid_q   <= access_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      access_q <= read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_valid_q) begin
      read_q <= access_q;
    end
  end

  // The weight fields go to the interpolator from the access stage, so it forms the scaled
  // corner weights a cycle before the corner words arrive.
  assign gather_interp_frac_valid_o = access_valid_q;
  assign gather_interp_frac_o.corner_valid = access_q.corner_valid;
  assign gather_interp_frac_o.frac_y = access_q.frac_y;
  assign gather_interp_frac_o.frac_x = access_q.frac_x;
  assign gather_interp_frac_o.mask = access_q.mask;
  assign gather_interp_frac_o.mask_en = access_q.mask_en;

  // The corner words go to the interpolator as the scratchpad or the line RAM returns them,
  // unregistered, so hits and misses reach it two cycles after the pop.
  assign gather_interp_valid_o = read_valid_q;

  always_comb begin
    gather_interp_o.tag = read_q.tag;
    gather_interp_o.corner = read_q.hit ? spad_gather_rd_data_i : line_rd_data;
    gather_interp_o.corner_valid = read_q.corner_valid;
    gather_interp_o.frac_y = read_q.frac_y;
    gather_interp_o.frac_x = read_q.frac_x;
    gather_interp_o.mask = read_q.mask;
    gather_interp_o.mask_en = read_q.mask_en;
    gather_interp_o.integer_pos = read_q.integer_pos;
    gather_interp_o.int4 = read_q.int4;
    gather_interp_o.pad = read_q.pad;
    gather_interp_o.pad_value = read_q.pad_value;
  end

  // A buffer release
  assign gather_cmd_a_free_o = access_valid_q && access_q.tag.a_done;
  assign gather_cmd_a_free_buffer_o = access_q.tag.a_buffer;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  assign unused_signals = ^{queue_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
