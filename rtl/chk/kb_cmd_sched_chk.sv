module kb_cmd_sched_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              stop,
    input logic                              clear,
    input kb_buf_state_e [              1:0] a_state_q,
    input kb_buf_state_e [              1:0] w_state_q,
    input kb_buf_state_e [              1:0] p_state_q,
    input kb_buf_state_e [              1:0] c_state_q,
    input kb_buf_state_e                     o_state_q,
    input logic          [  LoadClasses-1:0] load_fire,
    input kb_load_t      [  LoadClasses-1:0] load_head,
    input logic                              load_ofs,
    input logic                              compute_fire,
    input kb_compute_t                       compute_head,
    input logic                              post_fire,
    input kb_post_t                          post_head,
    input logic                              post_o_write,
    input kb_events_t                        unit_cmd_events_i,
    input logic          [  LoadClasses-1:0] load_expect_valid,
    input logic          [2*LoadClasses-1:0] load_expect,
    input logic                              a_expect_valid,
    input logic                              a_expect_buffer,
    input logic                              w_expect_valid,
    input logic                              w_expect_buffer,
    input logic                              c_ready_expect_valid,
    input logic                              c_ready_buffer,
    input logic                              c_free_expect_valid,
    input kb_expect_t                        c_free_expect,
    input logic                              p_expect_valid,
    input kb_expect_t                        p_expect,
    input logic                              o_ready_expect_valid,
    input logic                              o_free_expect_valid,
    input logic                              store_expect_valid,
    input logic                              walk_sched_start_i,
    input logic                              sched_walk_room_o,
    input logic                              desc_complete,
    input logic                              desc_valid,
    input logic                              dma_cmd_idle_i,
    input logic                              cmd_all_abort_o,
    input logic                              cmd_all_clear_o
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // load completions of this cycle, by class, ofs flag and buffer
  logic [LoadClasses-1:0] load_done;
  logic                   done_ofs;
  logic [LoadClasses-1:0] done_buffer;

  for (genvar k = 0; k < LoadClasses; k++) begin : g_done
    assign load_done[k]   = unit_cmd_events_i.load_done[k] && load_expect_valid[k] && !stop;
    assign done_buffer[k] = load_expect[2*k];
  end

  assign done_ofs = load_expect[2*LoadPof+1];

  // tokens only move one step around FREE, FILLING, READY, RELEASING
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    a_a_step :
    assert property (!clear && (a_state_q[b] != $past(
        a_state_q[b]
    )) && !$past(
        clear
    ) |-> a_state_q[b] == kb_buf_state_e'($past(
        a_state_q[b]
    ) + 1'b1));

    a_w_step :
    assert property (!clear && (w_state_q[b] != $past(
        w_state_q[b]
    )) && !$past(
        clear
    ) |-> w_state_q[b] == kb_buf_state_e'($past(
        w_state_q[b]
    ) + 1'b1));

    a_p_step :
    assert property (!clear && (p_state_q[b] != $past(
        p_state_q[b]
    )) && !$past(
        clear
    ) |-> p_state_q[b] == kb_buf_state_e'($past(
        p_state_q[b]
    ) + 1'b1));

    a_c_step :
    assert property (!clear && (c_state_q[b] != $past(
        c_state_q[b]
    )) && !$past(
        clear
    ) |-> c_state_q[b] == kb_buf_state_e'($past(
        c_state_q[b]
    ) + 1'b1));

    // a loaded buffer becomes READY only in the cycle after its own load completed
    a_a_ready_by_load :
    assert property (!clear && (a_state_q[b] == BufReady) && ($past(
        a_state_q[b]
    ) != BufReady) && !$past(
        clear
    ) |-> $past(
        load_done[LoadAct] && (done_buffer[LoadAct] == b)
    ));

    a_w_ready_by_load :
    assert property (!clear && (w_state_q[b] == BufReady) && ($past(
        w_state_q[b]
    ) != BufReady) && !$past(
        clear
    ) |-> $past(
        load_done[LoadWgt] && (done_buffer[LoadWgt] == b)
    ));

    a_p_ready_by_load :
    assert property (!clear && (p_state_q[b] == BufReady) && ($past(
        p_state_q[b]
    ) != BufReady) && !$past(
        clear
    ) |-> $past(
        load_done[LoadPof] && !done_ofs && (done_buffer[LoadPof] == b)
    ));

    c_a_released :
    cover property (a_state_q[b] == BufReleasing ##1 a_state_q[b] == BufFree);
  end

  a_o_step :
  assert property (!clear && (o_state_q != $past(
      o_state_q
  )) && !$past(
      clear
  ) |-> o_state_q == kb_buf_state_e'($past(
      o_state_q
  ) + 1'b1));

  // O follows its roles: a load or the first offset-mode POST fills it, the load's completion
  // or the last offset-mode POST's o_ready makes it READY, the last reading COMPUTE releases it
  // and agen's last offset read frees it
  a_o_filling_by_writer :
  assert property (!clear && (o_state_q == BufFilling) && ($past(
      o_state_q
  ) == BufFree) && !$past(
      clear
  ) |-> $past(
      (load_fire[LoadPof] && load_ofs) || (post_fire && post_o_write && post_head.o_first)
  ));

  a_o_ready_by_writer :
  assert property (!clear && (o_state_q == BufReady) && ($past(
      o_state_q
  ) == BufFilling) && !$past(
      clear
  ) |-> $past(
      (load_done[LoadPof] && done_ofs)
      || (unit_cmd_events_i.o_ready && o_ready_expect_valid && !stop)
  ));

  a_o_released_by_last_reader :
  assert property (!clear && (o_state_q == BufReleasing) && ($past(
      o_state_q
  ) == BufReady) && !$past(
      clear
  ) |-> $past(
      compute_fire && compute_head.o_last
  ));

  a_o_freed_by_last_read :
  assert property (!clear && (o_state_q == BufFree) && ($past(
      o_state_q
  ) == BufReleasing) && !$past(
      clear
  ) |-> $past(
      unit_cmd_events_i.o_free && o_free_expect_valid
  ));

  // dispatch only in the right token state
  a_act_load_free :
  assert property (load_fire[LoadAct] |-> a_state_q[load_head[LoadAct].map.buffer] == BufFree);

  a_wgt_load_free :
  assert property (load_fire[LoadWgt] |-> w_state_q[load_head[LoadWgt].map.buffer] == BufFree);

  a_par_load_free :
  assert property (load_fire[LoadPof] && !load_ofs
      |-> p_state_q[load_head[LoadPof].map.buffer] == BufFree);

  a_ofs_load_free :
  assert property (load_fire[LoadPof] && load_ofs |-> o_state_q == BufFree);

  // no COMPUTE or POST is dispatched before what it reads is complete
  a_compute_reads_ready :
  assert property (compute_fire |-> a_state_q[compute_head.a_buffer] == BufReady
      && w_state_q[compute_head.w_buffer] == BufReady);

  a_deform_reads_offsets_ready :
  assert property (compute_fire && compute_head.deform_phase |-> o_state_q == BufReady);

  a_o_last_reader_deform :
  assert property (compute_fire && compute_head.o_last |-> compute_head.deform_phase);

  a_compute_first_writer :
  assert property (compute_fire && compute_head.c_first && !compute_head.pair
      |-> c_state_q[compute_head.c_buffer] == BufFree);

  a_compute_later_writer :
  assert property (compute_fire && !compute_head.c_first && !compute_head.pair
      |-> c_state_q[compute_head.c_buffer] == BufFilling);

  a_pair_first_writer :
  assert property (compute_fire && compute_head.c_first && compute_head.pair
      |-> c_state_q == {BufFree, BufFree});

  a_pair_later_writer :
  assert property (compute_fire && !compute_head.c_first && compute_head.pair
      |-> c_state_q == {BufFilling, BufFilling});

  a_post_reads_ready :
  assert property (post_fire |-> c_state_q[post_head.c_buffer] == BufReady
      && p_state_q[post_head.p_buffer] == BufReady);

  a_post_both_reads_ready :
  assert property (post_fire && post_head.c_both
      |-> c_state_q == {BufReady, BufReady} && p_state_q == {BufReady, BufReady});

  a_post_both_offsets :
  assert property (post_fire && post_head.c_both |-> post_head.offsets_mode);

  a_post_o_first_writer :
  assert property (post_fire && post_o_write && post_head.o_first |-> o_state_q == BufFree);

  a_post_o_later_writer :
  assert property (post_fire && post_o_write && !post_head.o_first |-> o_state_q == BufFilling);

  // events arrive in dispatch order and name the expected buffer
  for (genvar k = 0; k < LoadClasses; k++) begin : g_load_event
    a_load_done_expected :
    assert property (unit_cmd_events_i.load_done[k] && !stop |-> load_expect_valid[k]);
  end

  a_a_free_expected :
  assert property (unit_cmd_events_i.a_free && !stop
      |-> a_expect_valid && unit_cmd_events_i.a_free_buffer == a_expect_buffer);

  a_w_free_expected :
  assert property (unit_cmd_events_i.w_free && !stop
      |-> w_expect_valid && unit_cmd_events_i.w_free_buffer == w_expect_buffer);

  a_c_ready_expected :
  assert property (unit_cmd_events_i.c_ready && !stop
      |-> c_ready_expect_valid && unit_cmd_events_i.c_ready_buffer == c_ready_buffer);

  a_c_free_expected :
  assert property (unit_cmd_events_i.c_free && !stop |-> c_free_expect_valid
      && (c_free_expect.both || unit_cmd_events_i.c_free_buffer == c_free_expect.buffer));

  a_p_free_expected :
  assert property (unit_cmd_events_i.p_free && !stop |-> p_expect_valid
      && (p_expect.both || unit_cmd_events_i.p_free_buffer == p_expect.buffer));

  a_o_ready_expected :
  assert property (unit_cmd_events_i.o_ready && !stop |-> o_ready_expect_valid);

  a_o_free_expected :
  assert property (unit_cmd_events_i.o_free && !stop |-> o_free_expect_valid);

  a_store_done_expected :
  assert property (unit_cmd_events_i.store_done && !stop |-> store_expect_valid);

  a_a_free_releasing :
  assert property (unit_cmd_events_i.a_free && a_expect_valid && !stop
      |-> a_state_q[a_expect_buffer] == BufReleasing);

  a_c_ready_filling :
  assert property (unit_cmd_events_i.c_ready && c_ready_expect_valid && !stop
      |-> c_state_q[c_ready_buffer] == BufFilling);

  // descriptors in flight
  a_start_has_room :
  assert property (walk_sched_start_i |-> sched_walk_room_o);

  a_complete_in_flight :
  assert property (desc_complete |-> desc_valid);

  // recovery
  a_clear_when_idle :
  assert property (cmd_all_clear_o |-> dma_cmd_idle_i && cmd_all_abort_o);

  a_clear_pulse :
  assert property (cmd_all_clear_o |=> !cmd_all_clear_o);

  a_abort_before_clear :
  assert property ($rose(cmd_all_clear_o) |-> $past(cmd_all_abort_o));

  c_clear :
  cover property (cmd_all_clear_o);

  c_two_chunks_one_c :
  cover property (compute_fire && !compute_head.c_first && compute_head.c_last);

  c_pair_last_writer :
  cover property (compute_fire && compute_head.pair && compute_head.c_last);

  c_offsets_both :
  cover property (post_fire && post_head.c_both);

  c_o_released :
  cover property (o_state_q == BufReleasing ##1 o_state_q == BufFree);

  // the offset buffer takes one first writer at a time
  a_one_o_first_writer :
  assert property (!(load_fire[LoadPof] && load_ofs && post_fire && post_o_write));

endmodule
