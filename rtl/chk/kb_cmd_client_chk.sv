module kb_cmd_client_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk_i,
    input logic                          rst_ni,
    input kb_host_cfg_t    [Clients-1:0] host_cmd_cfg_i,
    input kb_host_cmd_t    [Clients-1:0] host_cmd_pulse_i,
    input kb_client_ctrl_t               host_cmd_client_i,
    input kb_cmd_status_t  [Clients-1:0] cmd_host_status_o,
    input logic                          parked_q,
    input logic            [ClientW-1:0] owner_q,
    input logic            [        1:0] phase_q,
    input logic                          claim,
    input logic            [ClientW-1:0] pick,
    input logic                          idle,
    input logic                          drain_finish,
    input logic            [Clients-1:0] has_work,
    input logic            [Clients-1:0] ring_pending,
    input logic            [Clients-1:0] context_valid_q,
    input kb_host_cfg_t                  client_fetch_cfg_o,
    input logic                          client_walk_enable_o,
    input logic                          client_walk_cut_o,
    input kb_resume_t                    client_walk_resume_o,
    input logic                          client_sched_clear_o,
    input logic                          client_sched_abort_o,
    input logic                          walk_client_start_i,
    input logic                          walk_client_cut_i,
    input kb_resume_t                    walk_client_resume_i,
    input logic                          walk_client_busy_i,
    input logic                          sched_client_run_i,
    input logic                          drain_client_active_i,
    input logic                          drain_client_error_event_i,
    input kb_err_e                       drain_client_error_code_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [1:0] PhaseOwn = 2'd0;
  localparam logic [1:0] PhaseYield = 2'd1;
  localparam logic [1:0] PhaseClear = 2'd2;

  // At most three unit boundaries pass while a client of strictly higher priority waits: a
  // layer that starts in the cycle its work arrives, the cut of that layer, and its walker
  // stopping.
  localparam int unsigned BoundaryMax = 3;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ownership
  a_phase_legal :
  assert property (phase_q inside {PhaseOwn, PhaseYield, PhaseClear});

  a_claim_with_work :
  assert property (claim |-> parked_q && has_work[owner_q] && (pick == owner_q));

  a_owner_changes_at_clear :
  assert property ($changed(owner_q) |-> $past(client_sched_clear_o));

  a_park_at_end :
  assert property ($rose(parked_q) |-> $past(client_sched_clear_o || drain_finish));

  // the owner changes only at a switch clear, which comes at idle, so it never changes while
  // work is in flight
  a_owner_kept :
  assert property (!idle |=> $stable(owner_q));

  a_unpark :
  assert property ($fell(parked_q) |-> $past(claim || client_sched_clear_o));

  // a switch clear only at idle, never with a drain
  a_clear_at_idle :
  assert property (client_sched_clear_o |-> idle && sched_client_run_i && !drain_client_active_i);

  a_clear_after_yield :
  assert property (client_sched_clear_o |-> $past(phase_q == PhaseYield && idle));

  // no new layer and no new descriptor read of a yielding or parked owner
  a_yield_stops_start :
  assert property (phase_q != PhaseOwn |-> !client_walk_enable_o && !client_fetch_cfg_o.enable);

  a_parked_stops_start :
  assert property (parked_q && !claim |-> !client_walk_enable_o && !client_fetch_cfg_o.enable);

  a_start_by_owner :
  assert property (walk_client_start_i |-> !parked_q && (phase_q == PhaseOwn));

  a_cut_only_when_asked :
  assert property (walk_client_cut_i |-> client_walk_cut_o || $past(client_walk_cut_o));

  a_cut_for_higher :
  assert property (client_walk_cut_o |-> host_cmd_client_i.preempt
      && host_cmd_client_i.high[~owner_q] && !host_cmd_client_i.high[owner_q]);

  // a context is taken once, at a cut, and used once, at the resumed layer's start
  a_context_taken_once :
  assert property (walk_client_cut_i && sched_client_run_i |-> !context_valid_q[owner_q]);

  a_context_used_once :
  assert property (walk_client_start_i && context_valid_q[owner_q] |=> !context_valid_q[$past(
      owner_q
  )]);

  a_context_taken :
  assert property (walk_client_cut_i && sched_client_run_i
      && !host_cmd_pulse_i[owner_q].abort_request |=> context_valid_q[$past(
      owner_q
  )]);

  a_context_dropped_at_drain :
  assert property (drain_finish |=> !context_valid_q[$past(owner_q)]);

  for (genvar c = 0; c < Clients; c++) begin : g_context
    a_context_from_cut :
    assert property (!context_valid_q[c] ##1 context_valid_q[c] |-> $past(
        walk_client_cut_i && !parked_q && (owner_q == ClientW'(c))
    ));

    a_preempted_is_context :
    assert property (cmd_host_status_o[c].preempted == context_valid_q[c]);
  end

  // the position given back is the one saved, and zero without a context
  kb_resume_t [Clients-1:0] saved_q;

  for (genvar c = 0; c < Clients; c++) begin : g_saved
    always_ff @(posedge clk_i) begin
      if (walk_client_cut_i && (owner_q == ClientW'(c))) begin
        saved_q[c] <= walk_client_resume_i;
      end
    end
  end

  a_resume_saved :
  assert property (walk_client_start_i && context_valid_q[owner_q]
      |-> client_walk_resume_o == saved_q[owner_q]);

  a_resume_first_unit :
  assert property (walk_client_start_i && !context_valid_q[owner_q] |-> client_walk_resume_o == '0);

  // abort of a client whose work is not in flight: reported in the next cycle
  for (genvar c = 0; c < Clients; c++) begin : g_abort
    a_abort_at_once :
    assert property (host_cmd_pulse_i[c].abort_request
        && !(client_sched_abort_o && (owner_q == ClientW'(c)))
        |=> cmd_host_status_o[c].abort_event && !context_valid_q[c]);

    a_abort_clears_context :
    assert property (host_cmd_pulse_i[c].abort_request |=> !context_valid_q[c]);
  end

  // Progress: unit boundaries seen while a client of strictly higher priority has work and
  // the other client owns the block, or it is itself parked.
  logic [Clients-1:0] waiting;
  logic [Clients-1:0] boundary_over;
  logic               boundary;

  assign boundary = walk_client_start_i || walk_client_cut_i || $fell(walk_client_busy_i);

  for (genvar c = 0; c < Clients; c++) begin : g_progress
    logic [1:0] boundary_count_q;

    assign waiting[c] = has_work[c] && host_cmd_client_i.preempt && host_cmd_client_i.high[c]
        && !host_cmd_client_i.high[1-c] && !(!parked_q && (owner_q == ClientW'(c)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        boundary_count_q <= '0;
      end else if (!waiting[c] || drain_client_active_i) begin
        boundary_count_q <= '0;
      end else if (boundary && (boundary_count_q != 2'd3)) begin
        boundary_count_q <= boundary_count_q + 1'b1;
      end
    end

    assign boundary_over[c] = waiting[c] && !drain_client_active_i && boundary
        && (boundary_count_q == 2'(BoundaryMax));

    a_progress :
    assert property (!boundary_over[c]);

    c_waits :
    cover property (waiting[c] && !parked_q ##1 !waiting[c]);
  end

  c_switch :
  cover property (client_sched_clear_o);

  c_cut :
  cover property (walk_client_cut_i);

  c_resume :
  cover property (walk_client_start_i && context_valid_q[owner_q]);

  // reasons for a switch
  logic same_priority;

  assign same_priority = host_cmd_client_i.high[0] == host_cmd_client_i.high[1];

  c_switch_equal_priority :
  cover property (client_sched_clear_o && !parked_q && same_priority && has_work[owner_q]
      && has_work[~owner_q]);

  c_switch_preempt_cut :
  cover property (client_sched_clear_o && context_valid_q[owner_q]);

  c_switch_preempt_layer_end :
  cover property (client_sched_clear_o && !parked_q && !context_valid_q[owner_q]
      && host_cmd_client_i.high[~owner_q] && !host_cmd_client_i.high[owner_q]);

  c_switch_owner_done :
  cover property (client_sched_clear_o && !parked_q && !has_work[owner_q] && has_work[~owner_q]);

  c_switch_from_parked :
  cover property (client_sched_clear_o && parked_q);

  c_grant_both :
  cover property (claim && (has_work == '1));

  c_resume_disabled :
  cover property (walk_client_start_i && context_valid_q[owner_q]
      && !host_cmd_cfg_i[owner_q].enable);

  c_priority_change_context :
  cover property ($changed(host_cmd_client_i.high) && (context_valid_q != '0));

  c_contexts_both :
  cover property (context_valid_q == '1);

  // Errors and aborts. A drain that starts in a wait for idle is marked until it reports.
  logic drain_in_wait_q;
  logic wait_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_in_wait_q <= 1'b0;
    end else if (drain_finish) begin
      drain_in_wait_q <= 1'b0;
    end else if ((phase_q == PhaseYield) && !sched_client_run_i) begin
      drain_in_wait_q <= 1'b1;
    end
  end

  assign wait_error = drain_client_error_event_i && drain_in_wait_q;

  c_wait_error_axi_read :
  cover property (wait_error && (drain_client_error_code_i == ErrAxiRead));

  c_wait_error_axi_write :
  cover property (wait_error && (drain_client_error_code_i == ErrAxiWrite));

  c_wait_error_ecc :
  cover property (wait_error && (drain_client_error_code_i inside {ErrEccAct, ErrEccWgt}));

  c_wait_error_roi_record :
  cover property (wait_error && (drain_client_error_code_i == ErrRoiRecord));

  c_wait_abort :
  cover property (client_sched_abort_o && (phase_q == PhaseYield));

  // the abort clears the context at once, so the bin looks at the request and not the report
  c_wait_abort_after_cut :
  cover property (client_sched_abort_o && (phase_q == PhaseYield) && context_valid_q[owner_q]);

  c_error_clears_context :
  cover property (drain_client_error_event_i && context_valid_q[owner_q]);

  c_error_other_waiting :
  cover property (drain_client_error_event_i && has_work[~owner_q]);

  c_abort_in_cut :
  cover property (host_cmd_pulse_i[owner_q].abort_request && walk_client_cut_i);

  // The owner's abort holds the walker's start in its own cycle, so the resume is met by an
  // abort between the grant and the resumed layer's start.
  c_abort_before_resume :
  cover property (host_cmd_pulse_i[owner_q].abort_request && !parked_q && (phase_q == PhaseOwn)
      && context_valid_q[owner_q]);

  c_abort_in_clear :
  cover property (host_cmd_pulse_i[owner_q].abort_request && (phase_q == PhaseClear));

  // an abort of a client that does not run, by what it holds
  logic [Clients-1:0] running;
  logic [Clients-1:0] abort_other;

  for (genvar c = 0; c < Clients; c++) begin : g_running
    assign running[c] = !parked_q && (owner_q == ClientW'(c));
    assign abort_other[c] = host_cmd_pulse_i[c].abort_request && !running[c];
  end

  c_abort_other_context :
  cover property ((abort_other & context_valid_q) != '0);

  c_abort_other_waiting :
  cover property ((abort_other & ~context_valid_q & ring_pending) != '0);

  c_abort_other_idle :
  cover property ((abort_other & ~context_valid_q & ~ring_pending) != '0);

  // ring control and ERR_CLR of one client while the other runs
  c_ring_write_other_running :
  cover property (host_cmd_pulse_i[~owner_q].ring_reset && !parked_q && walk_client_busy_i);

  c_error_clear_other_running :
  cover property (host_cmd_pulse_i[~owner_q].error_clear && cmd_host_status_o[~owner_q].halted
      && !parked_q);

  c_reset_with_context :
  cover property (disable iff (1'b0) rst_ni && (context_valid_q != '0) ##1 !rst_ni);

endmodule
