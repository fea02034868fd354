module kb_cmd_client
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  kb_host_cfg_t    [ Clients-1:0] host_cmd_cfg_i,
    input  kb_host_cmd_t    [ Clients-1:0] host_cmd_pulse_i,
    input  kb_client_ctrl_t                host_cmd_client_i,
    output kb_cmd_status_t  [ Clients-1:0] cmd_host_status_o,
    input  logic                           spad_client_init_busy_i,
    output kb_host_cfg_t                   client_fetch_cfg_o,
    output logic            [RingIdxW-1:0] client_fetch_head_o,
    output logic                           client_fetch_hold_o,
    input  logic                           fetch_client_busy_i,
    input  logic                           cmd_dma_desc_valid_i,
    input  logic                           dma_cmd_idle_i,
    output logic                           client_roi_hold_o,
    output logic                           client_walk_enable_o,
    output logic                           client_walk_cut_o,
    output kb_resume_t                     client_walk_resume_o,
    input  logic                           walk_client_start_i,
    input  logic                           walk_client_cut_i,
    input  kb_resume_t                     walk_client_resume_i,
    input  logic                           walk_client_busy_i,
    output logic                           client_sched_abort_o,
    output logic                           client_sched_clear_o,
    input  logic                           sched_client_run_i,
    input  logic                           sched_client_complete_i,
    input  logic                           sched_client_irq_en_i,
    input  logic                           sched_client_busy_i,
    input  logic                           sched_client_idle_i,
    input  logic                           drain_client_active_i,
    input  logic                           drain_client_aborting_i,
    input  logic                           drain_client_error_event_i,
    input  kb_err_e                        drain_client_error_code_i,
    input  logic            [ RoiIdxW-1:0] drain_client_error_roi_i,
    input  logic                           drain_client_abort_event_i
);

  typedef logic [ClientW-1:0] client_t;

  typedef enum logic [1:0] {
    PhaseOwn,
    PhaseYield,
    PhaseClear
  } phase_e;

  // ownership
  client_t                                owner_q;
  logic                                   parked_q;
  client_t                                other;
  phase_e                                 phase_q;
  logic                                   started_q;
  client_t                                pick;
  logic                                   claim;
  logic                                   yield;
  logic                                   idle;
  client_t                                next_owner;
  logic                                   next_valid;
  logic                                   drain_finish;
  logic                                   owner_abort;

  // per client
  logic       [Clients-1:0]               own;
  logic       [Clients-1:0]               has_work;
  logic       [Clients-1:0]               ring_pending;
  logic       [Clients-1:0][RingIdxW-1:0] index_mask;
  logic       [Clients-1:0][RingIdxW-1:0] head_q;
  logic       [Clients-1:0][RingIdxW-1:0] head_next;
  logic       [Clients-1:0]               halted_q;
  logic       [Clients-1:0]               abort_now;
  logic       [Clients-1:0]               abort_event_q;
  logic       [Clients-1:0]               done_event_q;
  logic       [Clients-1:0]               context_valid_q;
  kb_resume_t [Clients-1:0]               context_q;
  logic       [Clients-1:0]               context_take;
  logic       [Clients-1:0]               context_drop;

  assign other = ~owner_q;
  assign drain_finish = drain_client_error_event_i || drain_client_abort_event_i;

  // work of each client
  for (genvar c = 0; c < Clients; c++) begin : g_work
    assign own[c] = (owner_q == client_t'(c));
    assign index_mask[c] = RingIdxW'((RingIdxW + 1)'(1) << host_cmd_cfg_i[c].ring_size_log2) - 1'b1;
    assign head_next[c] = (head_q[c] + 1'b1) & index_mask[c];
    assign ring_pending[c] = host_cmd_cfg_i[c].enable && (head_q[c] != host_cmd_cfg_i[c].ring_tail);
    assign has_work[c] = !halted_q[c] && !abort_event_q[c] && !host_cmd_pulse_i[c].abort_request
        && !(own[c] && drain_client_aborting_i) && (context_valid_q[c] || ring_pending[c]);
  end

  // A parked owner has nothing in flight and stands for a block without an owner: after
  // reset, after a drain, and after a switch that left neither client with work. The fetch
  // index stays at its head, so it takes the block back in the cycle in which its work is seen,
  // as a single client always did. The other client is reached through a switch. Between the
  // two, the higher priority goes first and client 0 on a tie, and neither is chosen while the
  // scratchpads initialize, so that both wait for the end of it.
  assign pick = (has_work[1] && (!has_work[0] || (host_cmd_client_i.high[1]
      && !host_cmd_client_i.high[0]))) ? client_t'(1) : client_t'(0);
  assign claim = parked_q && !spad_client_init_busy_i && has_work[owner_q] && (pick == owner_q);

  // The owner yields when the other client has work and either it has none, the other has the
  // higher priority, or both are equal and it has started a layer since its grant.
  always_comb begin
    if (parked_q) begin
      yield = has_work[other] && (pick == other);
    end else begin
      yield = has_work[other] && (!has_work[owner_q]
          || (host_cmd_client_i.high[other] && !host_cmd_client_i.high[owner_q])
          || ((host_cmd_client_i.high[other] == host_cmd_client_i.high[owner_q]) && started_q));
    end
  end

  // The wait for idle ends when the walker has stopped, every issued instruction has its
  // completion, and no read or write is outstanding or offered on the read port.
  assign idle = !walk_client_busy_i && sched_client_idle_i && !fetch_client_busy_i
      && !cmd_dma_desc_valid_i && dma_cmd_idle_i;

  // After a switch clear the other client owns the block if it has work, else the same one,
  // which is parked when neither has work. A switch away from a parked owner goes by priority.
  assign next_valid = has_work[other] || has_work[owner_q];
  assign next_owner = parked_q ? pick : has_work[other] ? other : owner_q;

  // An abort of the owner drains, except while it is parked or in the clear cycle of a switch,
  // when nothing of it is in flight and it is handled at once like the abort of any other
  // client.
  assign owner_abort = host_cmd_pulse_i[owner_q].abort_request && !parked_q
      && (phase_q != PhaseClear);
  assign client_sched_abort_o = owner_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q   <= '0;
      parked_q  <= 1'b1;
      phase_q   <= PhaseOwn;
      started_q <= 1'b0;
    end else begin
      if (walk_client_start_i) begin
        started_q <= 1'b1;
      end

      unique case (phase_q)
        PhaseOwn: begin
          if (drain_finish) begin
            // another drain starts when the owner aborts in this very cycle
            parked_q  <= !owner_abort;
            started_q <= 1'b0;
          end else if (claim) begin
            parked_q  <= 1'b0;
            started_q <= 1'b0;
          end else if (sched_client_run_i && (host_cmd_pulse_i[owner_q].ring_reset
              || (yield && !(parked_q && spad_client_init_busy_i)))) begin
            phase_q <= PhaseYield;
          end
        end
        PhaseYield: begin
          if (!sched_client_run_i) begin
            phase_q <= PhaseOwn;
          end else if (idle) begin
            phase_q <= PhaseClear;
          end
        end
        default: begin
          phase_q   <= PhaseOwn;
          owner_q   <= next_owner;
          parked_q  <= !next_valid;
          started_q <= 1'b0;
        end
      endcase
    end
  end

  assign client_sched_clear_o = (phase_q == PhaseClear);

  // fetch: the owner's ring, a single descriptor while a held layer waits to resume with
  // ENABLE clear
  always_comb begin
    client_fetch_cfg_o = host_cmd_cfg_i[owner_q];
    if (context_valid_q[owner_q] && !host_cmd_cfg_i[owner_q].enable) begin
      client_fetch_cfg_o.ring_tail = head_next[owner_q];
    end
    client_fetch_cfg_o.enable = (!parked_q || claim) && (phase_q == PhaseOwn)
        && !halted_q[owner_q] && !host_cmd_pulse_i[owner_q].ring_reset
        && (host_cmd_cfg_i[owner_q].enable || context_valid_q[owner_q]);
  end

  assign client_fetch_head_o = head_q[(phase_q==PhaseClear)?next_owner : owner_q];
  assign client_fetch_hold_o = (phase_q != PhaseOwn);
  assign client_roi_hold_o = (phase_q != PhaseOwn) && !walk_client_busy_i;

  // walker
  assign client_walk_enable_o = !parked_q && (phase_q == PhaseOwn) && !halted_q[owner_q]
      && !host_cmd_pulse_i[owner_q].ring_reset
      && (host_cmd_cfg_i[owner_q].enable || context_valid_q[owner_q]);
  assign client_walk_cut_o = !parked_q && (phase_q == PhaseYield) && host_cmd_client_i.preempt
      && host_cmd_client_i.high[other] && !host_cmd_client_i.high[owner_q];
  assign client_walk_resume_o = context_valid_q[owner_q] ? context_q[owner_q] : '0;

  // per-client registers
  for (genvar c = 0; c < Clients; c++) begin : g_client
    assign abort_now[c] = host_cmd_pulse_i[c].abort_request && !(own[c] && owner_abort);

    // An abort or a drain in the cycle of a cut wins, so the context is never taken then.
    assign context_take[c] = own[c] && walk_client_cut_i && sched_client_run_i;
    assign context_drop[c] = host_cmd_pulse_i[c].abort_request
        || (own[c] && (walk_client_start_i || drain_finish));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[c] <= '0;
      end else if (host_cmd_pulse_i[c].ring_reset) begin
        head_q[c] <= '0;
      end else if (own[c] && sched_client_complete_i) begin
        head_q[c] <= head_next[c];
      end
    end

    // An error recorded in the cycle of ERR_CLR wins.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halted_q[c] <= 1'b0;
      end else if (own[c] && drain_client_error_event_i) begin
        halted_q[c] <= 1'b1;
      end else if (host_cmd_pulse_i[c].error_clear) begin
        halted_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_event_q[c] <= 1'b0;
        done_event_q[c]  <= 1'b0;
      end else begin
        abort_event_q[c] <= abort_now[c];
        done_event_q[c]  <= own[c] && sched_client_complete_i && sched_client_irq_en_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        context_valid_q[c] <= 1'b0;
      end else if (context_drop[c]) begin
        context_valid_q[c] <= 1'b0;
      end else if (context_take[c]) begin
        context_valid_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (context_take[c]) begin
        context_q[c] <= walk_client_resume_i;
      end
    end

    // status
    assign cmd_host_status_o[c].head = head_q[c];
    assign cmd_host_status_o[c].busy = (own[c] && (drain_client_active_i || sched_client_busy_i
        || walk_client_busy_i || fetch_client_busy_i)) || context_valid_q[c] || abort_event_q[c];
    assign cmd_host_status_o[c].halted = halted_q[c];
    assign cmd_host_status_o[c].aborting = abort_event_q[c] || (own[c] && drain_client_aborting_i);
    assign cmd_host_status_o[c].draining = own[c] && drain_client_active_i;
    assign cmd_host_status_o[c].done_event = done_event_q[c];
    assign cmd_host_status_o[c].error_event = own[c] && drain_client_error_event_i;
    assign cmd_host_status_o[c].error_code = drain_client_error_code_i;
    assign cmd_host_status_o[c].error_index = head_q[c];
    assign cmd_host_status_o[c].error_roi = drain_client_error_roi_i;
    assign cmd_host_status_o[c].abort_event = abort_event_q[c]
        || (own[c] && drain_client_abort_event_i);
    assign cmd_host_status_o[c].preempted = context_valid_q[c];
  end

endmodule
