module fv_cmd_client
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input kb_host_cfg_t    [Clients-1:0] host_cmd_cfg_i,
    input kb_host_cmd_t    [Clients-1:0] host_cmd_pulse_i,
    input kb_client_ctrl_t               host_cmd_client_i,
    input logic                          spad_client_init_busy_i,
    input logic                          fetch_client_busy_i,
    input logic                          cmd_dma_desc_valid_i,
    input logic                          dma_cmd_idle_i,
    input logic                          sched_client_complete_i,
    input logic                          sched_client_irq_en_i,
    input logic                          sched_client_busy_i,
    input logic                          sched_client_idle_i,
    input kb_err_e                       drain_client_error_code_i,
    input logic            [RoiIdxW-1:0] drain_client_error_roi_i,
    input logic                          walk_start_choice,
    input logic                          walk_end_choice,
    input logic                          walk_cut_choice,
    input kb_resume_t                    walk_resume_choice,
    input logic                          error_choice,
    input logic                          drain_end_choice
);

  // Longest run, in cycles, of each bounded step of the environment: the walker's way to its
  // next unit boundary after a cut request, the wait for outstanding reads and completions
  // after it stops, and a drain.
  localparam int unsigned StepMax = 3;
  localparam int unsigned CountW = 3;

  // A client of strictly higher priority is granted within this many cycles: one to see its
  // work, the walker's boundary, the wait for idle and the clear.
  localparam int unsigned GrantMax = 2 * StepMax + 4;
  localparam int unsigned WaitW = 4;

  typedef logic [ClientW-1:0] client_t;

  kb_cmd_status_t [ Clients-1:0]            cmd_host_status;
  kb_host_cfg_t                             client_fetch_cfg;
  logic           [RingIdxW-1:0]            client_fetch_head;
  logic                                     client_fetch_hold;
  logic                                     client_roi_hold;
  logic                                     client_walk_enable;
  logic                                     client_walk_cut;
  kb_resume_t                               client_walk_resume;
  logic                                     client_sched_abort;
  logic                                     client_sched_clear;

  // environment: walker, drain and the idle signals
  logic                                     init_q = 1'b1;
  logic                                     init_done_q;
  logic                                     idle_q;
  logic                                     walk_busy_q;
  logic                                     walk_start;
  logic                                     walk_cut;
  logic                                     walk_end;
  logic           [  CountW-1:0]            walk_count_q;
  logic           [  CountW-1:0]            idle_count_q;
  logic                                     env_idle;
  logic           [         1:0]            drain_q;
  logic                                     drain_abort_q;
  logic                                     drain_error_q;
  logic           [  CountW-1:0]            drain_count_q;
  logic                                     drain_start;
  logic                                     drain_active;
  logic                                     drain_run;
  logic                                     drain_error_event;
  logic                                     drain_abort_event;

  // reference: the client of the work in flight and the saved positions
  logic                                     work_q;
  client_t                                  work_client_q;
  kb_resume_t     [ Clients-1:0]            saved_q;
  logic           [ Clients-1:0]            saved_valid_q;
  logic           [ Clients-1:0]            waiting;
  logic           [ Clients-1:0][WaitW-1:0] wait_count_q;

  kb_cmd_client u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .host_cmd_cfg_i            (host_cmd_cfg_i),
      .host_cmd_pulse_i          (host_cmd_pulse_i),
      .host_cmd_client_i         (host_cmd_client_i),
      .cmd_host_status_o         (cmd_host_status),
      .spad_client_init_busy_i   (spad_client_init_busy_i),
      .client_fetch_cfg_o        (client_fetch_cfg),
      .client_fetch_head_o       (client_fetch_head),
      .client_fetch_hold_o       (client_fetch_hold),
      .fetch_client_busy_i       (fetch_client_busy_i),
      .cmd_dma_desc_valid_i      (cmd_dma_desc_valid_i),
      .dma_cmd_idle_i            (dma_cmd_idle_i),
      .client_roi_hold_o         (client_roi_hold),
      .client_walk_enable_o      (client_walk_enable),
      .client_walk_cut_o         (client_walk_cut),
      .client_walk_resume_o      (client_walk_resume),
      .walk_client_start_i       (walk_start),
      .walk_client_cut_i         (walk_cut),
      .walk_client_resume_i      (walk_resume_choice),
      .walk_client_busy_i        (walk_busy_q),
      .client_sched_abort_o      (client_sched_abort),
      .client_sched_clear_o      (client_sched_clear),
      .sched_client_run_i        (drain_run),
      .sched_client_complete_i   (sched_client_complete_i),
      .sched_client_irq_en_i     (sched_client_irq_en_i),
      .sched_client_busy_i       (sched_client_busy_i),
      .sched_client_idle_i       (sched_client_idle_i),
      .drain_client_active_i     (drain_active),
      .drain_client_aborting_i   (drain_abort_q),
      .drain_client_error_event_i(drain_error_event),
      .drain_client_error_code_i (drain_client_error_code_i),
      .drain_client_error_roi_i  (drain_client_error_roi_i),
      .drain_client_abort_event_i(drain_abort_event)
  );

  // The walker starts a layer when enabled, ends it or, when asked, cuts it at a boundary, and
  // goes idle in the next cycle. A clear stops it.
  assign walk_start = walk_start_choice && client_walk_enable && !walk_busy_q && drain_run;
  assign walk_cut   = walk_busy_q && walk_cut_choice && client_walk_cut && drain_run;
  assign walk_end   = walk_busy_q && walk_end_choice && !walk_cut;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    idle_q <= u_dut.idle;
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (!spad_client_init_busy_i) begin
      init_done_q <= 1'b1;
    end
    if (!rst_ni || client_sched_clear || (drain_q == 2'd2)) begin
      walk_busy_q <= 1'b0;
    end else if (walk_start) begin
      walk_busy_q <= 1'b1;
    end else if (walk_cut || walk_end) begin
      walk_busy_q <= 1'b0;
    end

    if (!rst_ni || !walk_busy_q || !client_walk_cut) begin
      walk_count_q <= '0;
    end else if (walk_count_q != '1) begin
      walk_count_q <= walk_count_q + 1'b1;
    end

    if (!rst_ni || walk_busy_q || (u_dut.phase_q != 2'd1)) begin
      idle_count_q <= '0;
    end else if (idle_count_q != '1) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign env_idle = sched_client_idle_i && !fetch_client_busy_i && !cmd_dma_desc_valid_i
      && dma_cmd_idle_i;

  // A drain starts on the owner's abort or on an error of its work, and reports at its end.
  assign drain_start = (drain_q == 2'd0) && (client_sched_abort || (error_choice
      && !u_dut.parked_q));
  assign drain_active = (drain_q != 2'd0);
  assign drain_run = !drain_active && !drain_start;
  assign drain_error_event = (drain_q == 2'd3) && drain_error_q;
  assign drain_abort_event = (drain_q == 2'd3) && drain_abort_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q       <= 2'd0;
      drain_abort_q <= 1'b0;
      drain_error_q <= 1'b0;
      drain_count_q <= '0;
    end else begin
      drain_count_q <= (drain_q == 2'd1) ? drain_count_q + 1'b1 : '0;
      if (client_sched_abort) begin
        drain_abort_q <= 1'b1;
      end
      unique case (drain_q)
        2'd0: begin
          if (drain_start) begin
            drain_q       <= 2'd1;
            drain_error_q <= !client_sched_abort;
          end
        end
        2'd1: begin
          if (drain_end_choice) begin
            drain_q <= 2'd2;
          end
        end
        2'd2: drain_q <= 2'd3;
        default: begin
          drain_q       <= client_sched_abort ? 2'd1 : 2'd0;
          drain_abort_q <= client_sched_abort;
          drain_error_q <= 1'b0;
        end
      endcase
    end
  end

  // reference bookkeeping
  for (genvar c = 0; c < Clients; c++) begin : g_reference
    assign waiting[c] = u_dut.has_work[c] && host_cmd_client_i.preempt && host_cmd_client_i.high[c]
        && !host_cmd_client_i.high[1-c] && !spad_client_init_busy_i && !drain_active
        && !(!u_dut.parked_q && (u_dut.owner_q == client_t'(c)));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !waiting[c]) begin
        wait_count_q[c] <= '0;
      end else if (wait_count_q[c] != '1) begin
        wait_count_q[c] <= wait_count_q[c] + 1'b1;
      end

      if (!rst_ni || host_cmd_pulse_i[c].abort_request
          || (u_dut.own[c] && (walk_start || drain_error_event || drain_abort_event))) begin
        saved_valid_q[c] <= 1'b0;
      end else if (u_dut.own[c] && walk_cut) begin
        saved_valid_q[c] <= 1'b1;
        saved_q[c]       <= walk_resume_choice;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || client_sched_clear || (drain_q == 2'd2)) begin
      work_q <= 1'b0;
    end else if (walk_start) begin
      work_q        <= 1'b1;
      work_client_q <= u_dut.owner_q;
    end
  end

  // environment
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      // each bounded step ends in time
      assume (walk_count_q != CountW'(StepMax));
      assume (idle_count_q != CountW'(StepMax) || env_idle);
      assume (drain_count_q != CountW'(StepMax) || drain_end_choice);
      // completions and reads only while the owner has work
      assume (!sched_client_complete_i || (!u_dut.parked_q && work_q));
      assume (!sched_client_busy_i || !u_dut.parked_q);
      assume (!fetch_client_busy_i || !u_dut.parked_q);
      // the scratchpads initialize only after reset
      assume (!(init_done_q && spad_client_init_busy_i));
      // nothing is outstanding in the clear cycle of a switch, so no error arrives then
      assume (!(error_choice && (u_dut.phase_q == 2'd2)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // no work of one client while the other's is in flight
      a_one_owner :
      assert (!walk_start || (!u_dut.parked_q && (!work_q || (u_dut.owner_q == work_client_q))));
      a_owner_kept : assert (!work_q || (!u_dut.parked_q && (u_dut.owner_q == work_client_q)));

      // a switch clear only at idle
      a_clear_idle : assert (!client_sched_clear || (!walk_busy_q && idle_q && drain_run));

      // a context is taken once and used once, with the saved position
      a_context_matches_0 : assert (u_dut.context_valid_q[0] == saved_valid_q[0]);
      a_context_matches_1 : assert (u_dut.context_valid_q[1] == saved_valid_q[1]);
      a_taken_once : assert (!walk_cut || !u_dut.context_valid_q[u_dut.owner_q]);
      a_resume_saved :
      assert (!walk_start || (client_walk_resume == (saved_valid_q[u_dut.owner_q]
          ? saved_q[u_dut.owner_q] : '0)));

      // progress of a client of strictly higher priority
      a_progress_0 : assert (wait_count_q[0] != WaitW'(GrantMax));
      a_progress_1 : assert (wait_count_q[1] != WaitW'(GrantMax));
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{
    cmd_host_status,
    client_fetch_cfg,
    client_fetch_head,
    client_fetch_hold,
    client_roi_hold
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
