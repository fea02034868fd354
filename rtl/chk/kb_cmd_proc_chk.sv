module kb_cmd_proc_chk
  import kb_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          cmd_dma_desc_valid_o,
    input logic          [   AxiAddrW-1:0]               cmd_dma_desc_addr_o,
    input logic                                          cmd_dma_desc_ready_i,
    input logic          [LoadClasses-1:0]               cmd_dma_load_valid_o,
    input kb_load_t      [LoadClasses-1:0]               cmd_dma_load_o,
    input logic          [LoadClasses-1:0]               cmd_dma_load_ready_i,
    input logic                                          cmd_dma_store_valid_o,
    input kb_store_t                                     cmd_dma_store_o,
    input logic                                          cmd_dma_store_ready_i,
    input logic                                          cmd_seq_compute_valid_o,
    input kb_compute_t                                   cmd_seq_compute_o,
    input logic                                          cmd_seq_compute_ready_i,
    input logic                                          cmd_vpu_post_valid_o,
    input kb_post_t                                      cmd_vpu_post_o,
    input logic                                          cmd_vpu_post_ready_i,
    input logic                                          cmd_all_abort_o,
    input logic                                          cmd_all_clear_o,
    input logic                                          dma_cmd_error_i,
    input logic                                          dma_cmd_error_write_i,
    input logic                                          codebook_read_pending,
    input kb_host_cfg_t  [    Clients-1:0]               host_cmd_cfg_i,
    input logic                                          abort_request,
    input kb_ecc_event_t                                 spad_cmd_ecc_event_i,
    input kb_ecc_event_t                                 wspad_cmd_ecc_event_i,
    input logic                                          spad_cmd_init_busy_i,
    input logic                                          wspad_cmd_init_busy_i,
    input logic                                          walk_sched_error,
    input logic                                          roi_error_ready,
    input logic          [    Clients-1:0][RingIdxW-1:0] head,
    input kb_host_cmd_t  [    Clients-1:0]               host_cmd_pulse_i,
    input logic                                          owner_valid,
    input logic          [    ClientW-1:0]               owner,
    input logic                                          switch_clear,
    input logic                                          emit,
    input logic                                          walk_busy,
    input logic                                          issued_complete,
    input logic                                          fetch_busy,
    input logic                                          dma_cmd_idle_i,
    input logic                                          fetch_start,
    input logic                                          fetch_desc_taken,
    input logic                                          fetch_read_done,
    input logic                                          fetch_desc_valid,
    input logic                                          fetch_pending,
    input logic          [   RingIdxW-1:0]               fetch_index
    // verilator lint_on UNUSEDSIGNAL
);

  logic init_busy;
  logic ecc_ue_any;
  logic drain_cause;

  assign init_busy = spad_cmd_init_busy_i || wspad_cmd_init_busy_i;
  assign ecc_ue_any = spad_cmd_ecc_event_i.ue || wspad_cmd_ecc_event_i.ue;

  // Every cause of a drain. An uncorrectable read counts only when it was issued outside a
  // drain, so a bad word read while the block drains can never halt it afterwards.
  assign drain_cause = abort_request || dma_cmd_error_i || walk_sched_error
      || roi_error_ready || (spad_cmd_ecc_event_i.ue && !spad_cmd_ecc_event_i.drain)
      || (wspad_cmd_ecc_event_i.ue && !wspad_cmd_ecc_event_i.drain);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // an offered instruction stays, unchanged, until taken or cleared
  a_desc_held :
  assert property (cmd_dma_desc_valid_o && !cmd_dma_desc_ready_i && !cmd_all_clear_o
      |=> cmd_dma_desc_valid_o && $stable(
      cmd_dma_desc_addr_o
  ));

  for (genvar k = 0; k < LoadClasses; k++) begin : g_load
    a_load_held :
    assert property (cmd_dma_load_valid_o[k] && !cmd_dma_load_ready_i[k] && !cmd_all_clear_o
        |=> cmd_dma_load_valid_o[k] && $stable(
        cmd_dma_load_o[k]
    ));

    a_load_class :
    assert property (cmd_dma_load_valid_o[k] |-> (cmd_dma_load_o[k].map.dst
        == ((k == LoadAct) ? DstAct : (k == LoadWgt) ? DstWgt : DstPar))
        || ((k == LoadPof) && (cmd_dma_load_o[k].map.dst inside {DstOfs, DstRec})));
  end

  a_store_held :
  assert property (cmd_dma_store_valid_o && !cmd_dma_store_ready_i && !cmd_all_clear_o
      |=> cmd_dma_store_valid_o && $stable(
      cmd_dma_store_o
  ));

  a_compute_held :
  assert property (cmd_seq_compute_valid_o && !cmd_seq_compute_ready_i && !cmd_all_clear_o
      |=> cmd_seq_compute_valid_o && $stable(
      cmd_seq_compute_o
  ));

  a_post_held :
  assert property (cmd_vpu_post_valid_o && !cmd_vpu_post_ready_i && !cmd_all_clear_o
      |=> cmd_vpu_post_valid_o && $stable(
      cmd_vpu_post_o
  ));

  // no new instruction is offered while the block drains
  a_no_new_load_in_abort :
  assert property (cmd_all_abort_o && !$past(cmd_dma_load_valid_o[0]) |-> !cmd_dma_load_valid_o[0]);

  a_no_new_store_in_abort :
  assert property (cmd_all_abort_o && !$past(cmd_dma_store_valid_o) |-> !cmd_dma_store_valid_o);

  a_no_new_fetch_in_abort :
  assert property (cmd_all_abort_o && !$past(cmd_dma_desc_valid_o) |-> !cmd_dma_desc_valid_o);

  // instruction fields within their ranges, a level or ROI entry carrying only its table
  a_compute_blocks :
  assert property (cmd_seq_compute_valid_o && !cmd_seq_compute_o.level_entry
      && !cmd_seq_compute_o.roi_entry && !cmd_seq_compute_o.codebook_entry
      |-> cmd_seq_compute_o.blocks inside {[1 : ChunkBlocksMax]});

  a_compute_tile :
  assert property (cmd_seq_compute_valid_o && !cmd_seq_compute_o.level_entry
      && !cmd_seq_compute_o.roi_entry && !cmd_seq_compute_o.codebook_entry
      |-> cmd_seq_compute_o.tile_w != '0
      && cmd_seq_compute_o.tile_h != '0
      && (cmd_seq_compute_o.tile_w * cmd_seq_compute_o.tile_h) <= 16'(TilePixels));

  a_weight_chunk_size :
  assert property (cmd_dma_load_valid_o[LoadWgt]
      |-> cmd_dma_load_o[LoadWgt].box.count0 <= 16'(ChunkBlocksMax * BlockBytes / 16));

  // one index width per COMPUTE, never the refused value
  a_compute_codebook_value :
  assert property (cmd_seq_compute_valid_o |-> cmd_seq_compute_o.codebook
      inside {CodebookPlain, CodebookIndex4, CodebookIndex2});

  a_codebook_entry_alone :
  assert property (cmd_seq_compute_valid_o && cmd_seq_compute_o.codebook_entry
      |-> !cmd_seq_compute_o.level_entry && !cmd_seq_compute_o.roi_entry
      && (cmd_seq_compute_o.codebook == CodebookPlain));

  // a read error that meets the codebook read
  c_codebook_read_error :
  cover property (dma_cmd_error_i && !dma_cmd_error_write_i && codebook_read_pending);

  a_post_groups :
  assert property (cmd_vpu_post_valid_o |-> cmd_vpu_post_o.groups inside {2'd1, 2'd2});

  a_drain_has_cause :
  assert property (!cmd_all_abort_o ##1 cmd_all_abort_o |-> $past(drain_cause));

  // no descriptor or record read while the scratchpads initialize
  a_no_fetch_in_init :
  assert property (init_busy |-> !cmd_dma_desc_valid_o);

  c_ecc_ue_in_drain :
  cover property (cmd_all_abort_o && ecc_ue_any);

  c_ring_waits_for_init :
  cover property (init_busy && host_cmd_cfg_i[0].enable && (host_cmd_cfg_i[0].ring_tail != head[0]));

  // Every instruction in flight belongs to one client, the owner, which keeps the block until
  // all of it has completed or been cleared.
  logic               work_q;
  logic [ClientW-1:0] work_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q        <= 1'b0;
      work_client_q <= '0;
    end else if (cmd_all_clear_o) begin
      work_q <= 1'b0;
    end else if (emit) begin
      work_q        <= 1'b1;
      work_client_q <= owner;
    end else if (issued_complete && !walk_busy) begin
      work_q <= 1'b0;
    end
  end

  a_emit_by_owner :
  assert property (emit |-> owner_valid && (!work_q || (owner == work_client_q)));

  a_owner_keeps_work :
  assert property (work_q |-> owner_valid && (owner == work_client_q));

  a_switch_clear_idle :
  assert property (switch_clear |-> !walk_busy && issued_complete && !fetch_busy && dma_cmd_idle_i
      && !cmd_dma_desc_valid_o);

  // A ring write of a client that does not own the block leaves the shared fetch alone.
  for (genvar c = 0; c < Clients; c++) begin : g_ring_reset
    logic other_ring_reset;

    assign other_ring_reset = host_cmd_pulse_i[c].ring_reset
        && !(owner_valid && (owner == ClientW'(c))) && !cmd_all_clear_o;

    a_ring_reset_keeps_slot :
    assert property (other_ring_reset && fetch_desc_valid && !fetch_desc_taken |=> fetch_desc_valid);

    a_ring_reset_keeps_read :
    assert property (other_ring_reset && fetch_pending && !fetch_read_done |=> fetch_pending);

    a_ring_reset_keeps_index :
    assert property (other_ring_reset && !fetch_start |=> $stable(fetch_index));
  end

  a_outputs_known :
  assert property (!$isunknown(
      {
        cmd_dma_desc_valid_o,
        cmd_dma_load_valid_o,
        cmd_dma_store_valid_o,
        cmd_seq_compute_valid_o,
        cmd_vpu_post_valid_o,
        cmd_all_abort_o,
        cmd_all_clear_o
      }
  ));

endmodule
