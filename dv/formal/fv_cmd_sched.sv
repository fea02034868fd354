module fv_cmd_sched
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            client_sched_abort_i,
    input logic                            client_sched_clear_i,
    input logic                            walk_sched_start_i,
    input logic                            walk_sched_irq_en_i,
    input logic                            walk_sched_error_i,
    input kb_err_e                         walk_sched_error_code_i,
    input logic                            walk_sched_roi_error_i,
    input logic          [    RoiIdxW-1:0] walk_sched_roi_index_i,
    input logic          [LoadClasses-1:0] walk_sched_load_valid_i,
    input kb_load_t                        walk_sched_load_i,
    input logic                            walk_sched_load_first_i,
    input logic                            walk_sched_load_last_i,
    input logic                            walk_sched_compute_valid_i,
    input kb_compute_t                     walk_sched_compute_i,
    input logic                            walk_sched_post_valid_i,
    input kb_post_t                        walk_sched_post_i,
    input logic                            walk_sched_store_valid_i,
    input kb_cmd_store_t                   walk_sched_store_i,
    input logic                            cmd_dma_desc_valid_i,
    input logic                            cmd_dma_desc_ready_i,
    input logic          [LoadClasses-1:0] cmd_dma_load_ready_i,
    input logic                            cmd_dma_store_ready_i,
    input logic                            cmd_seq_compute_ready_i,
    input logic                            cmd_vpu_post_ready_i,
    input kb_events_t                      unit_cmd_events_i,
    input logic                            dma_cmd_error_i,
    input logic                            dma_cmd_error_write_i,
    input logic                            dma_cmd_idle_i,
    input logic                            spad_sched_ue_i,
    input logic                            wspad_sched_ue_i
);

  typedef struct packed {
    logic writing;
    logic filled;
    logic held;
  } token_t;

  localparam token_t TokenWriting = '{writing: 1'b1, filled: 1'b0, held: 1'b0};

  logic                          sched_client_complete;
  logic                          sched_client_irq_en;
  logic                          sched_client_busy;
  logic                          sched_client_idle;
  logic                          drain_client_active;
  logic                          drain_client_aborting;
  logic                          drain_client_error_event;
  kb_err_e                       drain_client_error_code;
  logic        [    RoiIdxW-1:0] drain_client_error_roi;
  logic                          drain_client_abort_event;
  logic        [LoadClasses-1:0] sched_walk_load_ready;
  logic                          sched_walk_compute_ready;
  logic                          sched_walk_post_ready;
  logic                          sched_walk_store_ready;
  logic                          sched_walk_run;
  logic                          sched_walk_idle;
  logic                          sched_walk_room;
  logic                          sched_walk_o_post_queued;
  logic        [LoadClasses-1:0] cmd_dma_load_valid;
  kb_load_t    [LoadClasses-1:0] cmd_dma_load;
  logic                          cmd_dma_store_valid;
  kb_store_t                     cmd_dma_store;
  logic                          cmd_seq_compute_valid;
  kb_compute_t                   cmd_seq_compute;
  logic                          cmd_vpu_post_valid;
  kb_post_t                      cmd_vpu_post;
  logic                          cmd_all_abort;
  logic                          cmd_all_clear;

  logic                          init_q = 1'b1;
  token_t      [            1:0] a_q;
  token_t      [            1:0] w_q;
  token_t      [            1:0] p_q;
  token_t      [            1:0] c_q;
  token_t      [            1:0] o_q;
  token_t      [            1:0] a_d;
  token_t      [            1:0] w_d;
  token_t      [            1:0] p_d;
  token_t      [            1:0] c_d;
  token_t      [            1:0] o_d;
  logic        [            1:0] c_open_q;
  logic                          o_open_q;
  logic        [            1:0] a_chain_q;
  logic        [            1:0] r_chain_q;
  logic        [            1:0] compute_writes;
  logic                          c_free_half_q;
  logic                          c_free_first_q;
  logic                          p_free_half_q;
  logic                          p_free_first_q;

  logic        [LoadClasses-1:0] load_fire;
  logic                          compute_fire;
  logic                          post_fire;
  kb_load_t    [LoadClasses-1:0] load;
  kb_compute_t                   compute;
  kb_post_t                      post;
  logic                          load_ofs;
  logic                          load_rec;
  logic        [LoadClasses-1:0] load_first;
  logic        [LoadClasses-1:0] load_last;
  logic                          compute_attn;
  logic                          compute_roi;
  logic                          compute_level;
  logic                          compute_a;
  logic                          compute_w;
  logic        [            1:0] compute_o;
  logic                          post_o_write;
  logic                          o_writers_race;
  logic                          c_free_target;
  logic                          p_free_target;

  kb_cmd_sched u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .client_sched_abort_i      (client_sched_abort_i),
      .client_sched_clear_i      (client_sched_clear_i),
      .sched_client_complete_o   (sched_client_complete),
      .sched_client_irq_en_o     (sched_client_irq_en),
      .sched_client_busy_o       (sched_client_busy),
      .sched_client_idle_o       (sched_client_idle),
      .drain_client_active_o     (drain_client_active),
      .drain_client_aborting_o   (drain_client_aborting),
      .drain_client_error_event_o(drain_client_error_event),
      .drain_client_error_code_o (drain_client_error_code),
      .drain_client_error_roi_o  (drain_client_error_roi),
      .drain_client_abort_event_o(drain_client_abort_event),
      .walk_sched_start_i        (walk_sched_start_i),
      .walk_sched_irq_en_i       (walk_sched_irq_en_i),
      .walk_sched_error_i        (walk_sched_error_i),
      .walk_sched_error_code_i   (walk_sched_error_code_i),
      .walk_sched_roi_error_i    (walk_sched_roi_error_i),
      .walk_sched_roi_index_i    (walk_sched_roi_index_i),
      .walk_sched_load_valid_i   (walk_sched_load_valid_i),
      .walk_sched_load_i         (walk_sched_load_i),
      .walk_sched_load_first_i   (walk_sched_load_first_i),
      .walk_sched_load_last_i    (walk_sched_load_last_i),
      .sched_walk_load_ready_o   (sched_walk_load_ready),
      .walk_sched_compute_valid_i(walk_sched_compute_valid_i),
      .walk_sched_compute_i      (walk_sched_compute_i),
      .sched_walk_compute_ready_o(sched_walk_compute_ready),
      .walk_sched_post_valid_i   (walk_sched_post_valid_i),
      .walk_sched_post_i         (walk_sched_post_i),
      .sched_walk_post_ready_o   (sched_walk_post_ready),
      .walk_sched_store_valid_i  (walk_sched_store_valid_i),
      .walk_sched_store_i        (walk_sched_store_i),
      .sched_walk_store_ready_o  (sched_walk_store_ready),
      .sched_walk_run_o          (sched_walk_run),
      .sched_walk_idle_o         (sched_walk_idle),
      .sched_walk_room_o         (sched_walk_room),
      .sched_walk_o_post_queued_o(sched_walk_o_post_queued),
      .cmd_dma_desc_valid_i      (cmd_dma_desc_valid_i),
      .cmd_dma_desc_ready_i      (cmd_dma_desc_ready_i),
      .cmd_dma_load_valid_o      (cmd_dma_load_valid),
      .cmd_dma_load_o            (cmd_dma_load),
      .cmd_dma_load_ready_i      (cmd_dma_load_ready_i),
      .cmd_dma_store_valid_o     (cmd_dma_store_valid),
      .cmd_dma_store_o           (cmd_dma_store),
      .cmd_dma_store_ready_i     (cmd_dma_store_ready_i),
      .cmd_seq_compute_valid_o   (cmd_seq_compute_valid),
      .cmd_seq_compute_o         (cmd_seq_compute),
      .cmd_seq_compute_ready_i   (cmd_seq_compute_ready_i),
      .cmd_vpu_post_valid_o      (cmd_vpu_post_valid),
      .cmd_vpu_post_o            (cmd_vpu_post),
      .cmd_vpu_post_ready_i      (cmd_vpu_post_ready_i),
      .unit_cmd_events_i         (unit_cmd_events_i),
      .dma_cmd_error_i           (dma_cmd_error_i),
      .dma_cmd_error_write_i     (dma_cmd_error_write_i),
      .dma_cmd_idle_i            (dma_cmd_idle_i),
      .spad_sched_ue_i           (spad_sched_ue_i),
      .wspad_sched_ue_i          (wspad_sched_ue_i),
      .cmd_all_abort_o           (cmd_all_abort),
      .cmd_all_clear_o           (cmd_all_clear)
  );

  assign load_fire = cmd_dma_load_valid & cmd_dma_load_ready_i;
  assign compute_fire = cmd_seq_compute_valid && cmd_seq_compute_ready_i;
  assign post_fire = cmd_vpu_post_valid && cmd_vpu_post_ready_i;
  assign load = cmd_dma_load;
  assign compute = cmd_seq_compute;
  assign post = cmd_vpu_post;
  assign load_ofs = (load[LoadPof].map.dst == DstOfs);
  assign load_rec = (load[LoadPof].map.dst == DstRec);
  assign post_o_write = post.offsets_mode && !post.offsets_store;
  assign o_writers_race = load_fire[LoadPof] && (load_ofs || load_rec) && post_fire && post_o_write;

  for (genvar k = 0; k < LoadClasses; k++) begin : g_roles
    assign load_first[k] = u_dut.load_head[k].first;
    assign load_last[k]  = u_dut.load_head[k].last;
  end

  // what a COMPUTE reads: a level, ROI or codebook entry nothing, an attention tile one offset
  // half and no weight bank, an ROI tile no weight bank, a deformable tile both halves
  assign compute_attn = (compute.op == OpAttn);
  assign compute_roi = (compute.op == OpRoi);
  assign compute_level = compute.level_entry || compute.roi_entry || compute.codebook_entry;
  assign compute_a = !compute_level && !compute.a_unused;
  assign compute_w = !compute_level && !compute_attn && !compute_roi;
  assign compute_o = compute_level ? 2'b00 : compute.deform_phase ? 2'b11
      : compute_attn ? (2'b01 << compute.o_half) : 2'b00;
  assign c_free_target = u_dut.u_board.c_free_expect.both ? unit_cmd_events_i.c_free_buffer
      : u_dut.u_board.c_free_expect.buffer;
  assign p_free_target = u_dut.u_board.p_expect.both ? unit_cmd_events_i.p_free_buffer
      : u_dut.u_board.p_expect.buffer;

  // writer chains as issued: a first writer opens a buffer, its last writer closes it
  assign compute_writes = compute.pair ? 2'b11 : (2'b01 << compute.c_buffer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_open_q  <= '0;
      o_open_q  <= 1'b0;
      a_chain_q <= '0;
      r_chain_q <= '0;
    end else if (cmd_all_clear) begin
      c_open_q  <= '0;
      o_open_q  <= 1'b0;
      a_chain_q <= '0;
      r_chain_q <= '0;
    end else begin
      if (load_fire[LoadAct]) begin
        a_chain_q[load[LoadAct].map.buffer] <= !load_last[LoadAct];
      end
      if (load_fire[LoadPof] && load_rec) begin
        r_chain_q[load[LoadPof].map.buffer] <= !load_last[LoadPof];
      end
      if (compute_fire && !compute_level) begin
        c_open_q <= compute.c_last ? (c_open_q & ~compute_writes) : (c_open_q | compute_writes);
      end
      if (post_fire && post_o_write) begin
        o_open_q <= !post.o_last;
      end
    end
  end

  // reset in the first cycle
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Engines report only work they were given, in program order, and the two halves of
  // a POST over both buffers free different buffers. After a clear, engines hold nothing.
  // The program marks the last offset reader only in the deformable phase or an attention
  // tile, never lets a tile without windows release an activation buffer, and starts every
  // chain of writers of a buffer with a first writer after the last writer of the one before.
  // Only window sets and record runs have more than one writer. These are stated on issue,
  // which the queues keep in program order.
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (!(compute_fire && !compute_level) || (compute.c_first
          ? ((c_open_q & compute_writes) == '0) : ((c_open_q & compute_writes) == compute_writes)));
      assume (!(post_fire && post_o_write) || (post.o_first ? !o_open_q : o_open_q));
      assume (!(compute_fire && !compute_level) || !compute.o_last || compute.deform_phase
          || compute_attn);
      assume (!(compute_fire && !compute_level) || !compute.a_unused || !compute.a_last);
      assume (!(compute_fire && compute_level) || ((compute.level_entry ? compute_attn
          : compute.roi_entry ? compute_roi : !compute_attn && !compute_roi) && !compute.c_first
          && !compute.c_last && !compute.a_last && !compute.o_last));
      assume (!(compute_fire && compute_roi) || (!compute.o_last && !compute.deform_phase
          && !compute.pair));
      assume (!load_fire[LoadAct] || (load_first[LoadAct]
          ? !a_chain_q[load[LoadAct].map.buffer] : a_chain_q[load[LoadAct].map.buffer]));
      assume (!load_fire[LoadWgt] || (load_first[LoadWgt] && load_last[LoadWgt]));
      assume (!(load_fire[LoadPof] && !load_rec) || (load_first[LoadPof] && load_last[LoadPof]));
      assume (!(load_fire[LoadPof] && load_rec) || (load_first[LoadPof]
          ? !r_chain_q[load[LoadPof].map.buffer] : r_chain_q[load[LoadPof].map.buffer]));
      for (int k = 0; k < LoadClasses; k++) begin
        assume (!unit_cmd_events_i.load_done[k] || u_dut.u_board.load_expect_valid[k]);
      end
      assume (!unit_cmd_events_i.a_free || u_dut.u_board.a_expect_valid);
      assume (!unit_cmd_events_i.w_free || u_dut.u_board.w_expect_valid);
      assume (!unit_cmd_events_i.c_ready || u_dut.u_board.c_ready_expect_valid);
      assume (!unit_cmd_events_i.c_free || u_dut.u_board.c_free_expect_valid);
      assume (!unit_cmd_events_i.p_free || u_dut.u_board.p_expect_valid);
      assume (!unit_cmd_events_i.o_ready || u_dut.u_board.o_ready_expect_valid);
      assume (!unit_cmd_events_i.o_free || u_dut.u_board.o_free_expect_valid);
      assume (!unit_cmd_events_i.store_done || u_dut.u_board.store_expect_valid);
      assume (!(unit_cmd_events_i.c_free && u_dut.u_board.c_free_expect.both && c_free_half_q)
          || (unit_cmd_events_i.c_free_buffer != c_free_first_q));
      assume (!(unit_cmd_events_i.p_free && u_dut.u_board.p_expect.both && p_free_half_q)
          || (unit_cmd_events_i.p_free_buffer != p_free_first_q));
      assume (!cmd_all_clear || (unit_cmd_events_i == '0));
      // a switch clear comes only when everything issued has completed, outside a drain
      assume (!client_sched_clear_i || (u_dut.issued_complete && !u_dut.stop));
      // a record error comes only as the walker's mark, never as a descriptor code
      assume (walk_sched_error_code_i != ErrRoiRecord);
    end
  end

  // a load completion counts only outside a drain's stop
  logic [LoadClasses-1:0] load_taken;

  assign load_taken = unit_cmd_events_i.load_done & {LoadClasses{!u_dut.stop}};

  // reference tokens: a writer in flight, data complete, readers holding it
  always_comb begin
    a_d = a_q;
    w_d = w_q;
    p_d = p_q;
    c_d = c_q;
    o_d = o_q;

    // completions, of which only a last writer's ends the fill
    if (load_taken[LoadAct] && u_dut.u_board.load_expect[LoadAct].last) begin
      a_d[u_dut.u_board.load_expect[LoadAct].buffer] = '{
          writing: 1'b0,
          filled: 1'b1,
          held: 1'b0
      };
    end
    if (load_taken[LoadWgt] && u_dut.u_board.load_expect[LoadWgt].last) begin
      w_d[u_dut.u_board.load_expect[LoadWgt].buffer] = '{
          writing: 1'b0,
          filled: 1'b1,
          held: 1'b0
      };
    end
    if (load_taken[LoadPof] && u_dut.u_board.load_expect[LoadPof].last) begin
      if (u_dut.u_board.load_expect[LoadPof].ofs) begin
        o_d[0] = '{writing: 1'b0, filled: 1'b1, held: 1'b0};
        o_d[1] = '{writing: 1'b0, filled: 1'b1, held: 1'b0};
      end else if (u_dut.u_board.load_expect[LoadPof].rec) begin
        o_d[u_dut.u_board.load_expect[LoadPof].buffer] = '{
            writing: 1'b0,
            filled: 1'b1,
            held: 1'b0
        };
      end else begin
        p_d[u_dut.u_board.load_expect[LoadPof].buffer] = '{
            writing: 1'b0,
            filled: 1'b1,
            held: 1'b0
        };
      end
    end
    if (unit_cmd_events_i.a_free) begin
      a_d[u_dut.u_board.a_expect_buffer] = '0;
    end
    if (unit_cmd_events_i.w_free) begin
      w_d[u_dut.u_board.w_expect_buffer] = '0;
    end
    if (unit_cmd_events_i.c_ready) begin
      c_d[u_dut.u_board.c_ready_buffer] = '{writing: 1'b0, filled: 1'b1, held: 1'b0};
    end
    if (unit_cmd_events_i.c_free) begin
      c_d[c_free_target] = '0;
    end
    if (unit_cmd_events_i.p_free) begin
      p_d[p_free_target] = '0;
    end
    if (unit_cmd_events_i.o_ready) begin
      o_d[0] = '{writing: 1'b0, filled: 1'b1, held: 1'b0};
      o_d[1] = '{writing: 1'b0, filled: 1'b1, held: 1'b0};
    end
    if (unit_cmd_events_i.o_free && u_dut.u_board.o_free_expect.both) begin
      o_d = '0;
    end else if (unit_cmd_events_i.o_free) begin
      o_d[u_dut.u_board.o_free_expect.buffer] = '0;
    end

    // dispatches
    if (load_fire[LoadAct]) begin
      a_d[load[LoadAct].map.buffer].writing = 1'b1;
    end
    if (load_fire[LoadWgt]) begin
      w_d[load[LoadWgt].map.buffer].writing = 1'b1;
    end
    if (load_fire[LoadPof] && load_ofs) begin
      o_d[0].writing = 1'b1;
      o_d[1].writing = 1'b1;
    end else if (load_fire[LoadPof] && load_rec) begin
      o_d[load[LoadPof].map.buffer].writing = 1'b1;
    end else if (load_fire[LoadPof]) begin
      p_d[load[LoadPof].map.buffer].writing = 1'b1;
    end
    if (compute_fire && !compute_level) begin
      if (compute_a) begin
        a_d[compute.a_buffer].held = 1'b1;
      end
      if (compute_w) begin
        w_d[compute.w_buffer].held = 1'b1;
      end
      if (compute.pair) begin
        c_d[0].writing = 1'b1;
        c_d[1].writing = 1'b1;
      end else begin
        c_d[compute.c_buffer].writing = 1'b1;
      end
      for (int b = 0; b < 2; b++) begin
        if (compute_o[b]) begin
          o_d[b].held = 1'b1;
        end
      end
    end
    if (post_fire) begin
      c_d[post.c_buffer].held = 1'b1;
      p_d[post.p_buffer].held = 1'b1;
      if (post.c_both) begin
        c_d[0].held = 1'b1;
        c_d[1].held = 1'b1;
        p_d[0].held = 1'b1;
        p_d[1].held = 1'b1;
      end
      if (post_o_write) begin
        o_d[0].writing = 1'b1;
        o_d[1].writing = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      w_q <= '0;
      p_q <= '0;
      c_q <= '0;
      o_q <= '0;
      c_free_half_q <= 1'b0;
      p_free_half_q <= 1'b0;
    end else if (cmd_all_clear) begin
      a_q <= '0;
      w_q <= '0;
      p_q <= '0;
      c_q <= '0;
      o_q <= '0;
      c_free_half_q <= 1'b0;
      p_free_half_q <= 1'b0;
    end else begin
      a_q <= a_d;
      w_q <= w_d;
      p_q <= p_d;
      c_q <= c_d;
      o_q <= o_d;
      if (unit_cmd_events_i.c_free && u_dut.u_board.c_free_expect.both) begin
        c_free_half_q  <= !c_free_half_q;
        c_free_first_q <= unit_cmd_events_i.c_free_buffer;
      end
      if (unit_cmd_events_i.p_free && u_dut.u_board.p_expect.both) begin
        p_free_half_q  <= !p_free_half_q;
        p_free_first_q <= unit_cmd_events_i.p_free_buffer;
      end
    end
  end

  // An activation, weight or parameter buffer leaves FILLING only on its last load's
  // completion. An offset half also leaves it on the last offset-mode POST's o_ready, which a
  // drain passes on.
  logic drain_leaves_filling;

  always_comb begin
    drain_leaves_filling = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if ((u_dut.u_board.a_state_q[b] == BufFilling) && (u_dut.u_board.a_state_d[b] != BufFilling))
        drain_leaves_filling = 1'b1;
      if ((u_dut.u_board.w_state_q[b] == BufFilling) && (u_dut.u_board.w_state_d[b] != BufFilling))
        drain_leaves_filling = 1'b1;
      if ((u_dut.u_board.p_state_q[b] == BufFilling) && (u_dut.u_board.p_state_d[b] != BufFilling))
        drain_leaves_filling = 1'b1;
      if ((u_dut.u_board.o_state_q[b] == BufFilling) && (u_dut.u_board.o_state_d[b] != BufFilling)
          && !unit_cmd_events_i.o_ready)
        drain_leaves_filling = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // one first writer of the offset buffer at a time
      a_one_o_writer : assert (!o_writers_race);

      // a record error is raised only when everything issued before it has completed
      a_roi_error_after_complete :
      assert (!(u_dut.u_drain.error_seen && (u_dut.u_drain.error_seen_code == ErrRoiRecord))
          || (u_dut.issued_complete && !u_dut.u_board.store_expect_valid));

      // a buffer is read only after the load or the writer that fills it has completed
      a_compute_reads_filled :
      assert (!compute_fire || ((!compute_a || (a_q[compute.a_buffer].filled
          && !a_q[compute.a_buffer].writing)) && (!compute_w || (w_q[compute.w_buffer].filled
          && !w_q[compute.w_buffer].writing))));

      // an offset half is read only after the last write of its fill has completed
      a_compute_reads_half_0 :
      assert (!(compute_fire && compute_o[0]) || (o_q[0].filled && !o_q[0].writing));
      a_compute_reads_half_1 :
      assert (!(compute_fire && compute_o[1]) || (o_q[1].filled && !o_q[1].writing));
      a_post_reads_filled :
      assert (!post_fire || (c_q[post.c_buffer].filled && !c_q[post.c_buffer].writing
          && p_q[post.p_buffer].filled && !p_q[post.p_buffer].writing && (!post.c_both
          || (c_q[0].filled && c_q[1].filled && !c_q[0].writing && !c_q[1].writing
          && p_q[0].filled && p_q[1].filled && !p_q[0].writing && !p_q[1].writing))));

      // a first writer finds the buffer empty and held by no reader
      a_load_a_free :
      assert (!(load_fire[LoadAct] && load_first[LoadAct])
          || (a_q[load[LoadAct].map.buffer] == '0));
      a_load_a_later :
      assert (!(load_fire[LoadAct] && !load_first[LoadAct]) || (a_q[load[LoadAct].map.buffer] == TokenWriting));
      a_load_w_free : assert (!load_fire[LoadWgt] || (w_q[load[LoadWgt].map.buffer] == '0));
      a_load_p_free :
      assert (!(load_fire[LoadPof] && !load_rec) || (load_ofs ? (o_q == '0)
          : (p_q[load[LoadPof].map.buffer] == '0)));

      // a half's fill starts only once its last fill was freed, and its later writers find
      // it being written and not yet read
      a_load_half_free :
      assert (!(load_fire[LoadPof] && load_rec && load_first[LoadPof])
          || (o_q[load[LoadPof].map.buffer] == '0));
      a_load_half_later :
      assert (!(load_fire[LoadPof] && load_rec && !load_first[LoadPof])
          || (o_q[load[LoadPof].map.buffer] == TokenWriting));
      a_compute_c_free :
      assert (!(compute_fire && compute.c_first) || (compute.pair ? (c_q == '0)
          : (c_q[compute.c_buffer] == '0)));
      a_compute_c_unread :
      assert (!(compute_fire && !compute_level) || (compute.pair ? (!c_q[0].held && !c_q[1].held
          && !c_q[0].filled
          && !c_q[1].filled) : (!c_q[compute.c_buffer].held && !c_q[compute.c_buffer].filled)));
      a_post_o_free :
      assert (!(post_fire && post_o_write) || (!o_q[0].held && !o_q[0].filled && !o_q[1].held
          && !o_q[1].filled && (!post.o_first || (o_q == '0))));

      // every token is freed once, by the reader that holds it
      a_free_a_held : assert (!unit_cmd_events_i.a_free || a_q[u_dut.u_board.a_expect_buffer].held);
      a_free_w_held : assert (!unit_cmd_events_i.w_free || w_q[u_dut.u_board.w_expect_buffer].held);
      a_free_c_held : assert (!unit_cmd_events_i.c_free || c_q[c_free_target].held);
      a_free_p_held : assert (!unit_cmd_events_i.p_free || p_q[p_free_target].held);
      // every fill of a half is freed once, by the reader that holds it
      a_free_half_0 :
      assert (!(unit_cmd_events_i.o_free && (u_dut.u_board.o_free_expect.both
          || !u_dut.u_board.o_free_expect.buffer)) || (o_q[0].held && o_q[0].filled && !o_q[0].writing));
      a_free_half_1 :
      assert (!(unit_cmd_events_i.o_free && (u_dut.u_board.o_free_expect.both
          || u_dut.u_board.o_free_expect.buffer)) || (o_q[1].held && o_q[1].filled && !o_q[1].writing));
      a_ready_c_writing :
      assert (!unit_cmd_events_i.c_ready || c_q[u_dut.u_board.c_ready_buffer].writing);
      a_ready_o_writing : assert (!unit_cmd_events_i.o_ready || (o_q[0].writing && o_q[1].writing));

      // a drain's stop takes no load completion, and no buffer that a load fills leaves FILLING
      a_load_done_withheld : assert (!u_dut.stop || (u_dut.u_board.load_event == '0));
      a_drain_keeps_filling : assert (!(u_dut.stop && !cmd_all_clear) || !drain_leaves_filling);
    end
  end

  // auxiliary invariants, which the induction needs
  logic aux_wrong_a;
  logic aux_wrong_w;
  logic aux_wrong_p;

  function automatic logic tok_ok(kb_buf_state_e state, token_t tok);
    case (state)
      BufFree:    return tok == '0;
      BufFilling: return tok.writing && !tok.filled && !tok.held;
      BufReady:   return !tok.writing && tok.filled;
      default:    return tok.held && tok.filled && !tok.writing;
    endcase
  endfunction

  always_comb begin
    aux_wrong_a = 1'b0;
    aux_wrong_w = 1'b0;
    aux_wrong_p = 1'b0;
    for (int b = 0; b < 2; b++) begin
      int nla, nla_last, nlw, nlp, nfa, nfw;
      nla = 0;
      nla_last = 0;
      nlw = 0;
      nlp = 0;
      nfa = 0;
      nfw = 0;
      for (int i = 0; i < 2; i++) begin
        if (i < int'(u_dut.u_board.load_expect_count[LoadAct])
            && (u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.rd_ptr_q ^ i[0]].buffer == b[0])) begin
          nla++;
          if (u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.rd_ptr_q ^ i[0]].last)
            nla_last++;
        end
        if (i < int'(u_dut.u_board.load_expect_count[LoadWgt])
            && (u_dut.u_board.g_load_expect[LoadWgt].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadWgt].u_expect.g_flops.rd_ptr_q ^ i[0]].buffer == b[0]))
          nlw++;
        if (i < int'(u_dut.u_board.load_expect_count[LoadPof])
            && !u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].ofs
            && !u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].rec
            && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].buffer == b[0]))
          nlp++;
        if (i < int'(u_dut.u_board.a_expect_count)
            && (u_dut.u_board.u_a_expect.g_flops.mem_q[u_dut.u_board.u_a_expect.g_flops.rd_ptr_q ^ i[0]] == b[0]))
          nfa++;
        if (i < int'(u_dut.u_board.w_expect_count)
            && (u_dut.u_board.u_w_expect.g_flops.mem_q[u_dut.u_board.u_w_expect.g_flops.rd_ptr_q ^ i[0]] == b[0]))
          nfw++;
      end
      // A window set is one chain of writers: it stays FILLING while the chain is open or
      // its last writer is outstanding, and nothing of the buffer follows that last writer.
      if (!tok_ok(u_dut.u_board.a_state_q[b], a_q[b])) aux_wrong_a = 1'b1;
      if (u_dut.u_board.a_state_q[b] == BufFilling) begin
        if ((nla_last + int'(a_chain_q[b])) != 1) aux_wrong_a = 1'b1;
      end else if ((nla != 0) || a_chain_q[b]) begin
        aux_wrong_a = 1'b1;
      end
      if ((u_dut.u_board.load_expect_count[LoadAct] == 2'd2)
          && (u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.rd_ptr_q].buffer == b[0]) && u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.rd_ptr_q].last
          && (u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.mem_q[!u_dut.u_board.g_load_expect[LoadAct].u_expect.g_flops.rd_ptr_q].buffer == b[0]))
        aux_wrong_a = 1'b1;
      if (nfa != int'(u_dut.u_board.a_state_q[b] == BufReleasing)) aux_wrong_a = 1'b1;
      if (!tok_ok(u_dut.u_board.w_state_q[b], w_q[b])) aux_wrong_w = 1'b1;
      if ((u_dut.u_board.w_state_q[b] == BufReady) && w_q[b].held) aux_wrong_w = 1'b1;
      if (nlw != int'(u_dut.u_board.w_state_q[b] == BufFilling)) aux_wrong_w = 1'b1;
      if (nfw != int'(u_dut.u_board.w_state_q[b] == BufReleasing)) aux_wrong_w = 1'b1;
      if (!tok_ok(u_dut.u_board.p_state_q[b], p_q[b])) aux_wrong_p = 1'b1;
      if ((u_dut.u_board.p_state_q[b] == BufReady) && p_q[b].held) aux_wrong_p = 1'b1;
      if (nlp != int'(u_dut.u_board.p_state_q[b] == BufFilling)) aux_wrong_p = 1'b1;
    end
    // weight, parameter and deformable offset loads are single writers
    for (int i = 0; i < 2; i++) begin
      if ((i < int'(u_dut.u_board.load_expect_count[LoadWgt]))
          && !u_dut.u_board.g_load_expect[LoadWgt].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadWgt].u_expect.g_flops.rd_ptr_q ^ i[0]].last)
        aux_wrong_w = 1'b1;
      if ((i < int'(u_dut.u_board.load_expect_count[LoadPof]))
          && !u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].rec
          && !u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].last)
        aux_wrong_p = 1'b1;
      if ((i < int'(u_dut.u_board.load_expect_count[LoadPof]))
          && u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].rec
          && u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].ofs)
        aux_wrong_p = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_aux_a : assert (!aux_wrong_a);
      a_aux_w : assert (!aux_wrong_w);
      a_aux_p : assert (!aux_wrong_p);
    end
  end

  logic aux_wrong_c;
  logic aux_wrong_o;
  logic aux_wrong_pf;

  always_comb begin
    aux_wrong_c  = 1'b0;
    aux_wrong_o  = 1'b0;
    aux_wrong_pf = 1'b0;
    for (int b = 0; b < 2; b++) begin
      int cov_r, cov_f, cov_p;
      cov_r = 0;
      cov_f = 0;
      cov_p = 0;
      for (int j = 0; j < 2; j++) begin
        kb_expect_t e;
        e = u_dut.u_board.u_c_ready_expect.g_flops.mem_q[u_dut.u_board.u_c_ready_expect.g_flops.rd_ptr_q^j[0]];
        if (j < int'(u_dut.u_board.c_ready_expect_count)) begin
          if (!e.both) begin
            if (e.buffer == b[0]) cov_r++;
          end else if ((j == 0) && u_dut.u_board.c_ready_half_q) begin
            if ((e.buffer ^ 1'b1) == b[0]) cov_r++;
          end else begin
            cov_r++;
          end
        end
        e = u_dut.u_board.u_c_free_expect.g_flops.mem_q[u_dut.u_board.u_c_free_expect.g_flops.rd_ptr_q^j[0]];
        if (j < int'(u_dut.u_board.c_free_expect_count)) begin
          if (!e.both) begin
            if (e.buffer == b[0]) cov_f++;
          end else if ((j == 0) && c_free_half_q) begin
            if ((c_free_first_q ^ 1'b1) == b[0]) cov_f++;
          end else begin
            cov_f++;
          end
        end
        e = u_dut.u_board.u_p_expect.g_flops.mem_q[u_dut.u_board.u_p_expect.g_flops.rd_ptr_q^j[0]];
        if (j < int'(u_dut.u_board.p_expect_count)) begin
          if (!e.both) begin
            if (e.buffer == b[0]) cov_p++;
          end else if ((j == 0) && p_free_half_q) begin
            if ((p_free_first_q ^ 1'b1) == b[0]) cov_p++;
          end else begin
            cov_p++;
          end
        end
      end
      case (u_dut.u_board.c_state_q[b])
        BufFree:
        if (!((c_q[b] == '0) && !c_open_q[b] && (cov_r == 0) && (cov_f == 0))) aux_wrong_c = 1'b1;
        BufFilling:
        if (!(c_q[b].writing && !c_q[b].filled && !c_q[b].held
            && (int'(c_open_q[b]) + cov_r == 1) && (cov_f == 0)))
          aux_wrong_c = 1'b1;
        BufReady:
        if (!(!c_q[b].writing && c_q[b].filled && !c_q[b].held && !c_open_q[b]
            && (cov_r == 0) && (cov_f == 0)))
          aux_wrong_c = 1'b1;
        default:
        if (!(c_q[b].held && c_q[b].filled && !c_q[b].writing && !c_open_q[b]
            && (cov_r == 0) && (cov_f == 1)))
          aux_wrong_c = 1'b1;
      endcase
      if ((u_dut.u_board.p_state_q[b] == BufReleasing) != (cov_p == 1)) aux_wrong_pf = 1'b1;
      if (cov_p > 1) aux_wrong_pf = 1'b1;
    end
    if (u_dut.u_board.c_free_half_q != c_free_half_q) aux_wrong_c = 1'b1;
    if (u_dut.u_board.p_free_half_q != p_free_half_q) aux_wrong_pf = 1'b1;
    if (u_dut.u_board.c_free_half_q && !(u_dut.u_board.c_free_expect_valid && u_dut.u_board.c_free_expect.both))
      aux_wrong_c = 1'b1;
    if (u_dut.u_board.p_free_half_q && !(u_dut.u_board.p_expect_valid && u_dut.u_board.p_expect.both))
      aux_wrong_pf = 1'b1;
    if (u_dut.u_board.c_ready_half_q && !(u_dut.u_board.c_ready_expect_valid && u_dut.u_board.c_ready_expect.both))
      aux_wrong_c = 1'b1;
    // Each offset half has one source of its READY while FILLING: an open record chain, an
    // outstanding last writer, an open chain of offset-mode POSTs or its o_ready.
    for (int b = 0; b < 2; b++) begin
      int nlo, nlo_last, nlo_ofs, cov_o;
      nlo = 0;
      nlo_last = 0;
      nlo_ofs = 0;
      cov_o = 0;
      for (int i = 0; i < 2; i++) begin
        if ((i < int'(u_dut.u_board.load_expect_count[LoadPof]))
            && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].ofs
            || (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].rec
            && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].buffer == b[0])))) begin
          nlo++;
          if (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].last)
            nlo_last++;
          if (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q ^ i[0]].ofs)
            nlo_ofs++;
        end
        if ((i < int'(u_dut.u_board.o_free_expect_count))
            && (u_dut.u_board.u_o_free_expect.g_flops.mem_q[u_dut.u_board.u_o_free_expect.g_flops.rd_ptr_q ^ i[0]].both
            || (u_dut.u_board.u_o_free_expect.g_flops.mem_q[u_dut.u_board.u_o_free_expect.g_flops.rd_ptr_q ^ i[0]].buffer
            == b[0])))
          cov_o++;
      end
      if ((u_dut.u_board.load_expect_count[LoadPof] == 2'd2) && u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].last
          && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].ofs || (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].rec
          && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].buffer == b[0])))
          && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[!u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].ofs || (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[!u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].rec
          && (u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.mem_q[!u_dut.u_board.g_load_expect[LoadPof].u_expect.g_flops.rd_ptr_q].buffer == b[0]))))
        aux_wrong_o = 1'b1;
      // a fill by offset-mode POSTs or by a deformable load has no other writer in flight
      if ((o_open_q || (u_dut.u_board.o_ready_expect_count != 0)) && (nlo != 0)) aux_wrong_o = 1'b1;
      if ((nlo_ofs != 0) && ((nlo != 1) || r_chain_q[b])) aux_wrong_o = 1'b1;
      case (u_dut.u_board.o_state_q[b])
        BufFree:
        if (!((o_q[b] == '0) && (nlo == 0) && !o_open_q && !r_chain_q[b]
            && (u_dut.u_board.o_ready_expect_count == 0) && (cov_o == 0)))
          aux_wrong_o = 1'b1;
        BufFilling:
        if (!(o_q[b].writing && !o_q[b].filled && !o_q[b].held && (cov_o == 0)
            && (nlo_last + int'(o_open_q) + int'(r_chain_q[b])
            + int'(u_dut.u_board.o_ready_expect_count) == 1)))
          aux_wrong_o = 1'b1;
        BufReady:
        if (!(!o_q[b].writing && o_q[b].filled && (nlo == 0) && !o_open_q && !r_chain_q[b]
            && (u_dut.u_board.o_ready_expect_count == 0) && (cov_o == 0)))
          aux_wrong_o = 1'b1;
        default:
        if (!(o_q[b].held && o_q[b].filled && !o_q[b].writing && (nlo == 0) && !o_open_q
            && !r_chain_q[b] && (u_dut.u_board.o_ready_expect_count == 0) && (cov_o == 1)))
          aux_wrong_o = 1'b1;
      endcase
    end
    // the POSTs' chain and o_ready fill both halves together
    if ((o_open_q || (u_dut.u_board.o_ready_expect_count != 0))
        && (u_dut.u_board.o_state_q != {BufFilling, BufFilling}))
      aux_wrong_o = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_aux_c : assert (!aux_wrong_c);
      a_aux_o : assert (!aux_wrong_o);
      a_aux_p_free : assert (!aux_wrong_pf);
    end
  end

  // completion queues hold at most two and their pointers agree with their counts
  logic aux_wrong_fifo;

  always_comb begin
    aux_wrong_fifo = 1'b0;
    if ((u_dut.u_board.g_load_expect[0].u_expect.count_q > 2'd2) || (u_dut.u_board.g_load_expect[0].u_expect.g_flops.wr_ptr_q != (u_dut.u_board.g_load_expect[0].u_expect.g_flops.rd_ptr_q ^ u_dut.u_board.g_load_expect[0].u_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.g_load_expect[1].u_expect.count_q > 2'd2) || (u_dut.u_board.g_load_expect[1].u_expect.g_flops.wr_ptr_q != (u_dut.u_board.g_load_expect[1].u_expect.g_flops.rd_ptr_q ^ u_dut.u_board.g_load_expect[1].u_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.g_load_expect[2].u_expect.count_q > 2'd2) || (u_dut.u_board.g_load_expect[2].u_expect.g_flops.wr_ptr_q != (u_dut.u_board.g_load_expect[2].u_expect.g_flops.rd_ptr_q ^ u_dut.u_board.g_load_expect[2].u_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_a_expect.count_q > 2'd2) || (u_dut.u_board.u_a_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_a_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_a_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_w_expect.count_q > 2'd2) || (u_dut.u_board.u_w_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_w_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_w_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_c_ready_expect.count_q > 2'd2) || (u_dut.u_board.u_c_ready_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_c_ready_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_c_ready_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_c_free_expect.count_q > 2'd2) || (u_dut.u_board.u_c_free_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_c_free_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_c_free_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_p_expect.count_q > 2'd2) || (u_dut.u_board.u_p_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_p_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_p_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_o_ready_expect.count_q > 2'd2) || (u_dut.u_board.u_o_ready_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_o_ready_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_o_ready_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
    if ((u_dut.u_board.u_o_free_expect.count_q > 2'd2) || (u_dut.u_board.u_o_free_expect.g_flops.wr_ptr_q != (u_dut.u_board.u_o_free_expect.g_flops.rd_ptr_q ^ u_dut.u_board.u_o_free_expect.count_q[0])))
      aux_wrong_fifo = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_aux_queues : assert (!aux_wrong_fifo);
    end
  end

endmodule
