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
    input kb_buf_state_e [              1:0] o_state_q,
    input logic          [  LoadClasses-1:0] load_fire,
    input kb_cmd_load_t  [  LoadClasses-1:0] load_head,
    input logic                              load_ofs,
    input logic                              load_rec,
    input logic                              compute_fire,
    input kb_compute_t                       compute_head,
    input logic                              post_fire,
    input kb_post_t                          post_head,
    input logic                              post_o_write,
    input kb_events_t                        unit_cmd_events_i,
    input logic          [  LoadClasses-1:0] board_load_done,
    input logic          [  LoadClasses-1:0] load_expect_valid,
    input logic          [4*LoadClasses-1:0] load_expect,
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
    input kb_expect_t                        o_free_expect,
    input logic                              store_expect_valid,
    input logic                              walk_sched_start_i,
    input logic                              sched_walk_room_o,
    input logic                              desc_complete,
    input logic                              desc_valid,
    input logic                              error_seen,
    input kb_err_e                           error_seen_code,
    input logic                              issued_complete,
    input logic                              roi_wait_q,
    input logic                              dma_cmd_idle_i,
    input logic                              cmd_all_abort_o,
    input logic                              cmd_all_clear_o,
    input logic                              spad_sched_ue_i,
    input logic                              wspad_sched_ue_i,
    input logic                              dma_cmd_error_i,
    input logic                              sched_walk_run_o,
    input logic                              client_sched_clear_i,
    input logic          [              1:0] act_filling_q,
    input logic                              act_flight_ready,
    input logic                              wgt_wait,
    input logic          [  LoadClasses-1:0] cmd_dma_load_valid_o
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // load completions of this cycle, by class, roles, offset kind and buffer
  logic [LoadClasses-1:0] load_done;
  logic                   done_ofs;
  logic                   done_rec;
  logic [LoadClasses-1:0] done_last;
  logic [LoadClasses-1:0] done_buffer;

  for (genvar k = 0; k < LoadClasses; k++) begin : g_done
    assign load_done[k]   = unit_cmd_events_i.load_done[k] && load_expect_valid[k] && !stop;
    assign done_buffer[k] = load_expect[4*k];
    assign done_last[k]   = load_expect[4*k+1];
  end

  assign done_rec = load_expect[4*LoadPof+2];
  assign done_ofs = load_expect[4*LoadPof+3];

  // instruction kinds
  logic compute_attn;
  logic compute_roi;
  logic compute_level;
  logic compute_deform_read;
  logic load_first_pof;
  logic load_last_pof;

  assign compute_attn = (compute_head.op == OpAttn);
  assign compute_roi = (compute_head.op == OpRoi);
  assign compute_level = compute_head.level_entry || compute_head.roi_entry
      || compute_head.codebook_entry;
  assign compute_deform_read = compute_head.deform_phase && !compute_level;
  assign load_first_pof = load_head[LoadPof].first;
  assign load_last_pof = load_head[LoadPof].last;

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
        load_done[LoadAct] && done_last[LoadAct] && (done_buffer[LoadAct] == b)
    ));

    a_w_ready_by_load :
    assert property (!clear && (w_state_q[b] == BufReady) && ($past(
        w_state_q[b]
    ) != BufReady) && !$past(
        clear
    ) |-> $past(
        load_done[LoadWgt] && done_last[LoadWgt] && (done_buffer[LoadWgt] == b)
    ));

    a_p_ready_by_load :
    assert property (!clear && (p_state_q[b] == BufReady) && ($past(
        p_state_q[b]
    ) != BufReady) && !$past(
        clear
    ) |-> $past(
        load_done[LoadPof] && done_last[LoadPof] && !done_ofs && !done_rec
        && (done_buffer[LoadPof] == b)
    ));

    // A drain's stop takes no load completion, the DMA's one in the first drain cycle
    // included, so a buffer that a load fills stays FILLING until the clear.
    a_drain_keeps_a_filling :
    assert property (stop && !clear && (a_state_q[b] == BufFilling) |=> a_state_q[b] == BufFilling);

    a_drain_keeps_w_filling :
    assert property (stop && !clear && (w_state_q[b] == BufFilling) |=> w_state_q[b] == BufFilling);

    a_drain_keeps_p_filling :
    assert property (stop && !clear && (p_state_q[b] == BufFilling) |=> p_state_q[b] == BufFilling);

    c_a_released :
    cover property (a_state_q[b] == BufReleasing ##1 a_state_q[b] == BufFree);
  end

  // Each offset half follows its roles. A deformable tile's load or first offset-mode POST fills
  // both halves and an attention tile's record load one. The last writer's completion, or the
  // last offset-mode POST's o_ready, makes a half READY, the last reading COMPUTE releases it
  // and the address generator's last offset read frees it. Unlike load completions, the
  // post-processor's and address generator's events are not withheld in a drain, and the
  // tokens follow them until the clear.
  logic [1:0] fill;
  logic [1:0] fill_done;
  logic [1:0] release_read;
  logic [1:0] free;
  logic [1:0] open_q;
  logic [1:0] complete_q;

  for (genvar b = 0; b < 2; b++) begin : g_half
    assign fill[b] = (load_fire[LoadPof] && load_first_pof && (load_ofs
        || (load_rec && (load_head[LoadPof].load.map.buffer == b))))
        || (post_fire && post_o_write && post_head.o_first);
    assign fill_done[b] = (load_done[LoadPof] && done_last[LoadPof] && (done_ofs
        || (done_rec && (done_buffer[LoadPof] == b))))
        || (unit_cmd_events_i.o_ready && o_ready_expect_valid);
    assign release_read[b] = compute_fire && !compute_level && compute_head.o_last
        && (compute_head.deform_phase || (compute_attn && (compute_head.o_half == b)));
    assign free[b] = unit_cmd_events_i.o_free && o_free_expect_valid
        && (o_free_expect.both || (o_free_expect.buffer == b));

    a_o_step :
    assert property (!clear && (o_state_q[b] != $past(
        o_state_q[b]
    )) && !$past(
        clear
    ) |-> o_state_q[b] == kb_buf_state_e'($past(
        o_state_q[b]
    ) + 1'b1));

    a_o_filling_by_writer :
    assert property (!clear && (o_state_q[b] == BufFilling) && ($past(
        o_state_q[b]
    ) == BufFree) && !$past(
        clear
    ) |-> $past(
        fill[b]
    ));

    a_o_ready_by_writer :
    assert property (!clear && (o_state_q[b] == BufReady) && ($past(
        o_state_q[b]
    ) == BufFilling) && !$past(
        clear
    ) |-> $past(
        fill_done[b]
    ));

    // in a drain only the last offset-mode POST's o_ready ends the fill of a half
    a_drain_keeps_o_filling :
    assert property (stop && !clear && (o_state_q[b] == BufFilling) && !fill_done[b]
        |=> o_state_q[b] == BufFilling);

    a_o_released_by_last_reader :
    assert property (!clear && (o_state_q[b] == BufReleasing) && ($past(
        o_state_q[b]
    ) == BufReady) && !$past(
        clear
    ) |-> $past(
        release_read[b]
    ));

    a_o_freed_by_last_read :
    assert property (!clear && (o_state_q[b] == BufFree) && ($past(
        o_state_q[b]
    ) == BufReleasing) && !$past(
        clear
    ) |-> $past(
        free[b]
    ));

    // Every fill of a half is freed exactly once, and no COMPUTE reads a half before its last
    // write has completed. A fill opens at its first writer's dispatch.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[b]     <= 1'b0;
        complete_q[b] <= 1'b0;
      end else if (clear) begin
        open_q[b]     <= 1'b0;
        complete_q[b] <= 1'b0;
      end else begin
        if (fill[b]) begin
          open_q[b]     <= 1'b1;
          complete_q[b] <= 1'b0;
        end else if (free[b]) begin
          open_q[b]     <= 1'b0;
          complete_q[b] <= 1'b0;
        end
        if (fill_done[b]) begin
          complete_q[b] <= 1'b1;
        end
      end
    end

    a_o_fill_once :
    assert property (fill[b] |-> !open_q[b]);

    a_o_free_once :
    assert property (free[b] |-> open_q[b] && complete_q[b]);

    a_o_read_complete :
    assert property (compute_fire && !compute_level
        && (compute_head.deform_phase || (compute_attn && (compute_head.o_half == b)))
        |-> open_q[b] && complete_q[b]);

    c_o_half_cycle :
    cover property (free[b] && !o_free_expect.both);
  end

  // dispatch only in the right token state
  a_act_load_free :
  assert property (load_fire[LoadAct] && load_head[LoadAct].first
      |-> a_state_q[load_head[LoadAct].load.map.buffer] == BufFree);

  a_act_load_later :
  assert property (load_fire[LoadAct] && !load_head[LoadAct].first
      |-> a_state_q[load_head[LoadAct].load.map.buffer] == BufFilling);

  a_wgt_load_free :
  assert property (load_fire[LoadWgt] |-> load_head[LoadWgt].first && load_head[LoadWgt].last
      && (w_state_q[load_head[LoadWgt].load.map.buffer] == BufFree));

  a_par_load_free :
  assert property (load_fire[LoadPof] && !load_ofs && !load_rec
      |-> load_first_pof && load_last_pof
      && (p_state_q[load_head[LoadPof].load.map.buffer] == BufFree));

  a_ofs_load_free :
  assert property (load_fire[LoadPof] && load_ofs
      |-> load_first_pof && load_last_pof && (o_state_q == {BufFree, BufFree}));

  a_rec_load_first :
  assert property (load_fire[LoadPof] && load_rec && load_first_pof
      |-> o_state_q[load_head[LoadPof].load.map.buffer] == BufFree);

  a_rec_load_later :
  assert property (load_fire[LoadPof] && load_rec && !load_first_pof
      |-> o_state_q[load_head[LoadPof].load.map.buffer] == BufFilling);

  // no COMPUTE or POST is dispatched before what it reads is complete
  a_compute_reads_ready :
  assert property (compute_fire && !compute_level
      |-> (compute_head.a_unused || (a_state_q[compute_head.a_buffer] == BufReady))
      && (compute_attn || compute_roi || (w_state_q[compute_head.w_buffer] == BufReady)));

  a_deform_reads_offsets_ready :
  assert property (compute_fire && compute_deform_read |-> o_state_q == {BufReady, BufReady});

  a_attn_reads_half_ready :
  assert property (compute_fire && compute_attn && !compute_level
      |-> o_state_q[compute_head.o_half] == BufReady);

  a_o_last_reader_deform :
  assert property (compute_fire && !compute_level && compute_head.o_last
      |-> compute_head.deform_phase || compute_attn);

  a_a_unused_not_last :
  assert property (compute_fire && compute_head.a_unused |-> !compute_head.a_last);

  // a level, ROI or codebook entry takes no token and is no instruction of any buffer
  a_level_entry_roles :
  assert property (compute_fire && compute_level && !compute_head.codebook_entry
      |-> (compute_head.level_entry ? compute_attn : compute_roi) && !compute_head.a_last
      && !compute_head.c_first && !compute_head.c_last && !compute_head.o_last);

  a_codebook_entry_roles :
  assert property (compute_fire && compute_head.codebook_entry
      |-> !compute_head.level_entry && !compute_head.roi_entry && !compute_head.a_last
      && !compute_head.c_first && !compute_head.c_last && !compute_head.o_last
      && !compute_head.deform_phase && !compute_head.pair);

  c_codebook_entry :
  cover property (compute_fire && compute_head.codebook_entry);

  a_roi_no_offsets :
  assert property (compute_fire && compute_roi |-> !compute_head.o_last
      && !compute_head.deform_phase && !compute_head.pair);

  a_compute_first_writer :
  assert property (compute_fire && !compute_level && compute_head.c_first && !compute_head.pair
      |-> c_state_q[compute_head.c_buffer] == BufFree);

  a_compute_later_writer :
  assert property (compute_fire && !compute_level && !compute_head.c_first && !compute_head.pair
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
  assert property (post_fire && post_o_write && post_head.o_first
      |-> o_state_q == {BufFree, BufFree});

  a_post_o_later_writer :
  assert property (post_fire && post_o_write && !post_head.o_first
      |-> o_state_q == {BufFilling, BufFilling});

  // events arrive in dispatch order and name the expected buffer
  for (genvar k = 0; k < LoadClasses; k++) begin : g_load_event
    a_load_done_expected :
    assert property (unit_cmd_events_i.load_done[k] && !stop |-> load_expect_valid[k]);

    // the board takes no load completion in any cycle of a drain, its first included
    a_load_done_withheld :
    assert property (stop |-> !board_load_done[k]);

    c_load_done_in_stop :
    cover property (stop && unit_cmd_events_i.load_done[k] && load_expect_valid[k]);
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
  assert property (unit_cmd_events_i.o_free && !stop |-> o_free_expect_valid
      && (o_free_expect.both || (unit_cmd_events_i.o_free_half == o_free_expect.buffer)));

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
  c_record_error_wait :
  cover property (roi_wait_q && !issued_complete && store_expect_valid);

  a_roi_error_after_complete :
  assert property (error_seen && (error_seen_code == ErrRoiRecord)
      |-> issued_complete && !store_expect_valid);

  // an uncorrectable read stops the walker at once and starts the drain in the next cycle
  a_ecc_error_stops_walker :
  assert property (spad_sched_ue_i || wspad_sched_ue_i |-> !sched_walk_run_o);

  a_ecc_error_drains :
  assert property ((spad_sched_ue_i || wspad_sched_ue_i) && !stop |=> cmd_all_abort_o);

  // code order: AXI error, activation, weight, then the walker's and ROI record errors
  a_ecc_act_code :
  assert property (error_seen && (error_seen_code == ErrEccAct)
      |-> spad_sched_ue_i && !dma_cmd_error_i);

  a_ecc_wgt_code :
  assert property (error_seen && (error_seen_code == ErrEccWgt)
      |-> wspad_sched_ue_i && !spad_sched_ue_i && !dma_cmd_error_i);

  a_ecc_code_taken :
  assert property (spad_sched_ue_i || wspad_sched_ue_i |-> error_seen
      && (error_seen_code inside {ErrEccAct, ErrEccWgt, ErrAxiRead, ErrAxiWrite}));

  c_ecc_act_and_wgt :
  cover property (spad_sched_ue_i && wspad_sched_ue_i);

  c_ecc_and_axi_error :
  cover property ((spad_sched_ue_i || wspad_sched_ue_i) && dma_cmd_error_i);

  // a drain's clear comes with the abort, a switch clear without it
  a_clear_when_idle :
  assert property (cmd_all_clear_o |-> dma_cmd_idle_i && (cmd_all_abort_o || client_sched_clear_i));

  a_switch_clear_alone :
  assert property (client_sched_clear_i |-> !cmd_all_abort_o && issued_complete);

  a_clear_pulse :
  assert property (cmd_all_clear_o |=> !cmd_all_clear_o);

  a_abort_before_clear :
  assert property ($rose(cmd_all_clear_o) && !client_sched_clear_i |-> $past(cmd_all_abort_o));

  c_clear :
  cover property (cmd_all_clear_o);

  c_two_chunks_one_c :
  cover property (compute_fire && !compute_head.c_first && compute_head.c_last);

  c_pair_last_writer :
  cover property (compute_fire && compute_head.pair && compute_head.c_last);

  c_offsets_both :
  cover property (post_fire && post_head.c_both);

  c_o_released :
  cover property (o_state_q == {BufReleasing, BufReleasing} ##1 o_state_q == {BufFree, BufFree});

  c_o_halves_apart :
  cover property (o_state_q[0] == BufReady && o_state_q[1] == BufFilling);

  // the offset buffer takes one first writer at a time
  a_one_o_first_writer :
  assert property (!(load_fire[LoadPof] && (load_ofs || load_rec) && post_fire && post_o_write));

  // free and ready events other than those of A and C above
  a_w_free_releasing :
  assert property (unit_cmd_events_i.w_free && w_expect_valid && !stop
                   |-> w_state_q[w_expect_buffer] == BufReleasing);

  a_c_free_releasing :
  assert property (unit_cmd_events_i.c_free && c_free_expect_valid && !stop
                   |-> c_state_q[c_free_expect.both ? unit_cmd_events_i.c_free_buffer
                   : c_free_expect.buffer] == BufReleasing);

  a_p_free_releasing :
  assert property (unit_cmd_events_i.p_free && p_expect_valid && !stop
                   |-> p_state_q[p_expect.both ? unit_cmd_events_i.p_free_buffer
                   : p_expect.buffer] == BufReleasing);

  a_o_free_releasing :
  assert property (unit_cmd_events_i.o_free && o_free_expect_valid && !stop
                   |-> o_free_expect.both ? (o_state_q == {BufReleasing, BufReleasing})
                   : (o_state_q[o_free_expect.buffer] == BufReleasing));

  a_o_ready_filling :
  assert property (unit_cmd_events_i.o_ready && o_ready_expect_valid && !stop
                   |-> o_state_q == {BufFilling, BufFilling});

  // weight hold behind a window
  for (genvar b = 0; b < 2; b++) begin : g_act_filling
    a_act_filling :
    assert property (act_filling_q[b] == (a_state_q[b] == BufFilling));
  end

  a_act_flight_room :
  assert property (load_fire[LoadAct] |-> act_flight_ready);

  a_wgt_wait_silent :
  assert property (wgt_wait |-> !cmd_dma_load_valid_o[LoadWgt]);

endmodule
