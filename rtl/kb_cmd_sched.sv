module kb_cmd_sched
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            client_sched_abort_i,
    input  logic                            client_sched_clear_i,
    output logic                            sched_client_complete_o,
    output logic                            sched_client_irq_en_o,
    output logic                            sched_client_busy_o,
    output logic                            sched_client_idle_o,
    output logic                            drain_client_active_o,
    output logic                            drain_client_aborting_o,
    output logic                            drain_client_error_event_o,
    output kb_err_e                         drain_client_error_code_o,
    output logic          [    RoiIdxW-1:0] drain_client_error_roi_o,
    output logic                            drain_client_abort_event_o,
    input  logic                            walk_sched_start_i,
    input  logic                            walk_sched_irq_en_i,
    input  logic                            walk_sched_error_i,
    input  kb_err_e                         walk_sched_error_code_i,
    input  logic                            walk_sched_roi_error_i,
    input  logic          [    RoiIdxW-1:0] walk_sched_roi_index_i,
    input  logic          [LoadClasses-1:0] walk_sched_load_valid_i,
    input  kb_load_t                        walk_sched_load_i,
    input  logic                            walk_sched_load_first_i,
    input  logic                            walk_sched_load_last_i,
    output logic          [LoadClasses-1:0] sched_walk_load_ready_o,
    input  logic                            walk_sched_compute_valid_i,
    input  kb_compute_t                     walk_sched_compute_i,
    output logic                            sched_walk_compute_ready_o,
    input  logic                            walk_sched_post_valid_i,
    input  kb_post_t                        walk_sched_post_i,
    output logic                            sched_walk_post_ready_o,
    input  logic                            walk_sched_store_valid_i,
    input  kb_cmd_store_t                   walk_sched_store_i,
    output logic                            sched_walk_store_ready_o,
    output logic                            sched_walk_run_o,
    output logic                            sched_walk_idle_o,
    output logic                            sched_walk_room_o,
    output logic                            sched_walk_o_post_queued_o,
    input  logic                            cmd_dma_desc_valid_i,
    input  logic                            cmd_dma_desc_ready_i,
    output logic          [LoadClasses-1:0] cmd_dma_load_valid_o,
    output kb_load_t      [LoadClasses-1:0] cmd_dma_load_o,
    input  logic          [LoadClasses-1:0] cmd_dma_load_ready_i,
    output logic                            cmd_dma_store_valid_o,
    output kb_store_t                       cmd_dma_store_o,
    input  logic                            cmd_dma_store_ready_i,
    output logic                            cmd_seq_compute_valid_o,
    output kb_compute_t                     cmd_seq_compute_o,
    input  logic                            cmd_seq_compute_ready_i,
    output logic                            cmd_vpu_post_valid_o,
    output kb_post_t                        cmd_vpu_post_o,
    input  logic                            cmd_vpu_post_ready_i,
    input  kb_events_t                      unit_cmd_events_i,
    input  logic                            dma_cmd_error_i,
    input  logic                            dma_cmd_error_write_i,
    input  logic                            dma_cmd_idle_i,
    input  logic                            spad_sched_ue_i,
    input  logic                            wspad_sched_ue_i,
    output logic                            cmd_all_abort_o,
    output logic                            cmd_all_clear_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned DescCountW = $clog2(DescSlots + 1);
  // the scoreboard expects at most two LOADs of a class
  localparam int unsigned ActFlightDepth = 2;
  localparam int unsigned ActFlightCountW = $clog2(ActFlightDepth + 1);

  typedef struct packed {
    logic last;
    logic buffer;
  } act_flight_t;

  // recovery control
  logic                                             stop;
  logic                                             clear;
  logic                                             dma_handshake;
  logic                                             issued_complete;
  kb_events_t                                       board_events;

  // queue outputs and dispatch
  kb_cmd_load_t                                     load_in;
  logic          [LoadClasses-1:0]                  load_head_valid;
  kb_cmd_load_t  [LoadClasses-1:0]                  load_head;
  logic          [LoadClasses-1:0]                  load_fire;
  logic          [LoadClasses-1:0]                  load_held_q;
  logic                                             compute_head_valid;
  kb_compute_t                                      compute_head;
  logic                                             compute_fire;
  logic                                             compute_held_q;
  logic                                             post_head_valid;
  kb_post_t                                         post_head;
  logic                                             post_fire;
  logic                                             post_held_q;
  logic                                             store_head_valid;
  kb_cmd_store_t                                    store_head;
  logic                                             store_fire;
  logic                                             store_held_q;
  logic          [LoadClasses-1:0][QueueCountW-1:0] load_count;
  logic          [QueueCountW-1:0]                  compute_count;
  logic          [QueueCountW-1:0]                  post_count;
  logic          [QueueCountW-1:0]                  store_count;
  logic          [LoadClasses-1:0]                  load_ok;
  logic                                             compute_ok;
  logic                                             post_ok;
  logic                                             store_ok;
  logic                                             o_post_in;
  logic                                             expect_empty;

  // weight loads behind a window
  act_flight_t                                      act_flight_in;
  logic                                             act_flight_ready;
  logic                                             act_flight_valid;
  act_flight_t                                      act_flight;
  logic                                             act_flight_done;
  logic          [ActFlightCountW-1:0]              act_flight_count;
  logic          [                1:0]              act_filling_q;
  logic          [                1:0]              act_filling_set;
  logic          [                1:0]              act_filling_clear;
  logic                                             wgt_ahead_q;
  logic                                             compute_entry;
  logic                                             wgt_wait;
  logic          [LoadClasses-1:0]                  load_wait;

  // descriptors in flight
  logic                                             desc_ready;
  logic                                             desc_valid;
  logic                                             desc_irq_en;
  logic          [ DescCountW-1:0]                  desc_count;
  logic                                             desc_complete;


  // instruction queues, one per engine and load class
  assign load_in = '{
          load: walk_sched_load_i,
          first: walk_sched_load_first_i,
          last: walk_sched_load_last_i
      };

  for (genvar k = 0; k < LoadClasses; k++) begin : g_load_queue
    kb_fifo #(
        .T    (kb_cmd_load_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clear),
        .in_valid_i (walk_sched_load_valid_i[k]),
        .in_ready_o (sched_walk_load_ready_o[k]),
        .in_data_i  (load_in),
        .out_valid_o(load_head_valid[k]),
        .out_ready_i(load_fire[k]),
        .out_data_o (load_head[k]),
        .count_o    (load_count[k])
    );
  end

  kb_fifo #(
      .T    (kb_compute_t),
      .Depth(QueueDepth)
  ) u_compute_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clear),
      .in_valid_i (walk_sched_compute_valid_i),
      .in_ready_o (sched_walk_compute_ready_o),
      .in_data_i  (walk_sched_compute_i),
      .out_valid_o(compute_head_valid),
      .out_ready_i(compute_fire),
      .out_data_o (compute_head),
      .count_o    (compute_count)
  );

  kb_fifo #(
      .T    (kb_post_t),
      .Depth(QueueDepth)
  ) u_post_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clear),
      .in_valid_i (walk_sched_post_valid_i),
      .in_ready_o (sched_walk_post_ready_o),
      .in_data_i  (walk_sched_post_i),
      .out_valid_o(post_head_valid),
      .out_ready_i(post_fire),
      .out_data_o (post_head),
      .count_o    (post_count)
  );

  kb_fifo #(
      .T    (kb_cmd_store_t),
      .Depth(QueueDepth)
  ) u_store_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clear),
      .in_valid_i (walk_sched_store_valid_i),
      .in_ready_o (sched_walk_store_ready_o),
      .in_data_i  (walk_sched_store_i),
      .out_valid_o(store_head_valid),
      .out_ready_i(store_fire),
      .out_data_o (store_head),
      .count_o    (store_count)
  );

  // No load completion counts while a drain stops the block. The DMA withholds them only from
  // the cycle after cmd_all_abort rises, so the first drain cycle is masked here, once for the
  // board and the filling windows.
  always_comb begin
    board_events = unit_cmd_events_i;
    board_events.load_done = unit_cmd_events_i.load_done & {LoadClasses{!stop}};
  end

  // scoreboard and expected completions
  assign o_post_in = walk_sched_post_valid_i && sched_walk_post_ready_o && walk_sched_post_i.o_first
      && walk_sched_post_i.offsets_mode && !walk_sched_post_i.offsets_store;

  kb_cmd_board u_board (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .sched_board_clear_i        (clear),
      .sched_board_pof_valid_i    (load_head_valid[LoadPof]),
      .sched_board_load_i         (load_head),
      .sched_board_compute_i      (compute_head),
      .sched_board_post_i         (post_head),
      .sched_board_store_last_i   (store_head.desc_last),
      .sched_board_load_fire_i    (load_fire),
      .sched_board_compute_fire_i (compute_fire),
      .sched_board_post_fire_i    (post_fire),
      .sched_board_store_fire_i   (store_fire),
      .sched_board_o_post_in_i    (o_post_in),
      .unit_cmd_events_i          (board_events),
      .board_sched_load_ok_o      (load_ok),
      .board_sched_compute_ok_o   (compute_ok),
      .board_sched_post_ok_o      (post_ok),
      .board_sched_store_ok_o     (store_ok),
      .board_sched_o_post_queued_o(sched_walk_o_post_queued_o),
      .board_sched_empty_o        (expect_empty),
      .board_sched_desc_complete_o(desc_complete)
  );

  // A chunk's weight LOAD waits while the window of the COMPUTE at the head loads and that
  // COMPUTE already has its weights, so that the read port serves the window first. This
  // shortens the wait of the array at a layer's start or resume.
  assign act_flight_in = '{
          last: load_head[LoadAct].last,
          buffer: load_head[LoadAct].load.map.buffer
      };
  assign act_flight_done = board_events.load_done[LoadAct] && act_flight_valid;

  kb_fifo #(
      .T    (act_flight_t),
      .Depth(ActFlightDepth)
  ) u_act_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clear),
      .in_valid_i (load_fire[LoadAct]),
      .in_ready_o (act_flight_ready),
      .in_data_i  (act_flight_in),
      .out_valid_o(act_flight_valid),
      .out_ready_i(act_flight_done),
      .out_data_o (act_flight),
      .count_o    (act_flight_count)
  );

  always_comb begin
    act_filling_set   = '0;
    act_filling_clear = '0;
    if (load_fire[LoadAct]) begin
      act_filling_set[load_head[LoadAct].load.map.buffer] = 1'b1;
    end
    if (act_flight_done && act_flight.last) begin
      act_filling_clear[act_flight.buffer] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_filling_q <= '0;
    end else if (clear) begin
      act_filling_q <= '0;
    end else if ((act_filling_set | act_filling_clear) != '0) begin
      act_filling_q <= (act_filling_q | act_filling_set) & ~act_filling_clear;
    end
  end

  assign compute_entry = compute_head.level_entry || compute_head.roi_entry
      || compute_head.codebook_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wgt_ahead_q <= 1'b0;
    end else if (clear) begin
      wgt_ahead_q <= 1'b0;
    end else if (load_fire[LoadWgt] && load_head[LoadWgt].last) begin
      wgt_ahead_q <= 1'b1;
    end else if (compute_fire && !compute_entry) begin
      wgt_ahead_q <= 1'b0;
    end
  end

  assign wgt_wait = wgt_ahead_q && compute_head_valid && !compute_entry && !compute_head.a_unused
      && act_filling_q[compute_head.a_buffer] && load_head[LoadWgt].first && !load_held_q[LoadWgt];

  always_comb begin
    load_wait = '0;
    load_wait[LoadWgt] = wgt_wait;
  end

  // While stopped, only an instruction already offered stays valid until it is taken.
  assign cmd_dma_load_valid_o = load_head_valid & load_ok & ~load_wait
      & ({LoadClasses{!stop}} | load_held_q);
  assign cmd_seq_compute_valid_o = compute_head_valid && compute_ok && (!stop || compute_held_q);
  assign cmd_vpu_post_valid_o = post_head_valid && post_ok && (!stop || post_held_q);
  assign cmd_dma_store_valid_o = store_head_valid && store_ok && (!stop || store_held_q);

  for (genvar k = 0; k < LoadClasses; k++) begin : g_load_out
    assign cmd_dma_load_o[k] = load_head[k].load;
  end
  assign cmd_seq_compute_o = compute_head;
  assign cmd_vpu_post_o = post_head;
  assign cmd_dma_store_o = store_head.store;

  assign load_fire = cmd_dma_load_valid_o & cmd_dma_load_ready_i;
  assign compute_fire = cmd_seq_compute_valid_o && cmd_seq_compute_ready_i;
  assign post_fire = cmd_vpu_post_valid_o && cmd_vpu_post_ready_i;
  assign store_fire = cmd_dma_store_valid_o && cmd_dma_store_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_held_q    <= '0;
      compute_held_q <= 1'b0;
      post_held_q    <= 1'b0;
      store_held_q   <= 1'b0;
    end else if (clear) begin
      load_held_q    <= '0;
      compute_held_q <= 1'b0;
      post_held_q    <= 1'b0;
      store_held_q   <= 1'b0;
    end else begin
      load_held_q    <= cmd_dma_load_valid_o & ~cmd_dma_load_ready_i;
      compute_held_q <= cmd_seq_compute_valid_o && !cmd_seq_compute_ready_i;
      post_held_q    <= cmd_vpu_post_valid_o && !cmd_vpu_post_ready_i;
      store_held_q   <= cmd_dma_store_valid_o && !cmd_dma_store_ready_i;
    end
  end

  // descriptors in flight

  kb_fifo #(
      .T    (logic),
      .Depth(DescSlots)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clear),
      .in_valid_i (walk_sched_start_i),
      .in_ready_o (desc_ready),
      .in_data_i  (walk_sched_irq_en_i),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_complete),
      .out_data_o (desc_irq_en),
      .count_o    (desc_count)
  );

  assign sched_client_complete_o = desc_complete && desc_valid;
  assign sched_client_irq_en_o = desc_irq_en;

  // errors and abort
  assign dma_handshake = (cmd_dma_desc_valid_i && cmd_dma_desc_ready_i) || (|load_fire)
      || store_fire;

  // nothing issued is still waiting for its completion
  assign issued_complete = !(|load_head_valid) && !compute_head_valid && !post_head_valid
      && !store_head_valid && expect_empty;

  kb_cmd_drain u_drain (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .client_sched_abort_i         (client_sched_abort_i),
      .client_sched_clear_i         (client_sched_clear_i),
      .walk_sched_error_i           (walk_sched_error_i),
      .walk_sched_error_code_i      (walk_sched_error_code_i),
      .walk_sched_roi_error_i       (walk_sched_roi_error_i),
      .walk_sched_roi_index_i       (walk_sched_roi_index_i),
      .dma_cmd_error_i              (dma_cmd_error_i),
      .dma_cmd_error_write_i        (dma_cmd_error_write_i),
      .dma_cmd_idle_i               (dma_cmd_idle_i),
      .spad_sched_ue_i              (spad_sched_ue_i),
      .wspad_sched_ue_i             (wspad_sched_ue_i),
      .sched_drain_handshake_i      (dma_handshake),
      .sched_drain_issued_complete_i(issued_complete),
      .drain_sched_stop_o           (stop),
      .drain_sched_clear_o          (clear),
      .drain_sched_run_o            (sched_walk_run_o),
      .drain_sched_abort_o          (cmd_all_abort_o),
      .drain_client_active_o        (drain_client_active_o),
      .drain_client_aborting_o      (drain_client_aborting_o),
      .drain_client_error_event_o   (drain_client_error_event_o),
      .drain_client_error_code_o    (drain_client_error_code_o),
      .drain_client_error_roi_o     (drain_client_error_roi_o),
      .drain_client_abort_event_o   (drain_client_abort_event_o)
  );

  assign cmd_all_clear_o = clear;

  // walker and arbiter
  assign sched_walk_idle_o = !desc_valid;
  assign sched_walk_room_o = desc_ready;
  assign sched_client_busy_o = desc_valid;
  assign sched_client_idle_o = issued_complete;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_counts;
  assign unused_counts = ^{load_count, compute_count, post_count, store_count, desc_count,
      act_flight_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
