module kb_cmd_proc_chk
  import kb_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            cmd_dma_desc_valid_o,
    input logic          [   AxiAddrW-1:0] cmd_dma_desc_addr_o,
    input logic                            cmd_dma_desc_ready_i,
    input logic          [LoadClasses-1:0] cmd_dma_load_valid_o,
    input kb_load_t      [LoadClasses-1:0] cmd_dma_load_o,
    input logic          [LoadClasses-1:0] cmd_dma_load_ready_i,
    input logic                            cmd_dma_store_valid_o,
    input kb_store_t                       cmd_dma_store_o,
    input logic                            cmd_dma_store_ready_i,
    input logic                            cmd_seq_compute_valid_o,
    input kb_compute_t                     cmd_seq_compute_o,
    input logic                            cmd_seq_compute_ready_i,
    input logic                            cmd_vpu_post_valid_o,
    input kb_post_t                        cmd_vpu_post_o,
    input logic                            cmd_vpu_post_ready_i,
    input logic                            cmd_all_abort_o,
    input logic                            cmd_all_clear_o,
    input logic                            dma_cmd_error_i,
    input logic                            dma_cmd_error_write_i,
    input logic                            codebook_read_pending,
    input kb_host_cfg_t                    host_cmd_cfg_i,
    input kb_host_cmd_t                    host_cmd_pulse_i,
    input kb_ecc_event_t                   spad_cmd_ecc_event_i,
    input kb_ecc_event_t                   wspad_cmd_ecc_event_i,
    input logic                            spad_cmd_init_busy_i,
    input logic                            wspad_cmd_init_busy_i,
    input logic                            walk_sched_error,
    input logic                            roi_error_ready,
    input logic          [   RingIdxW-1:0] head
    // verilator lint_on UNUSEDSIGNAL
);

  logic init_busy;
  logic ecc_ue_any;
  logic drain_cause;

  assign init_busy = spad_cmd_init_busy_i || wspad_cmd_init_busy_i;
  assign ecc_ue_any = spad_cmd_ecc_event_i.ue || wspad_cmd_ecc_event_i.ue;

  // Every cause of a drain. An uncorrectable read counts only when it was issued outside a
  // drain, so a bad word read while the block drains can never halt it afterwards.
  assign drain_cause = host_cmd_pulse_i.abort_request || dma_cmd_error_i || walk_sched_error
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
  cover property (init_busy && host_cmd_cfg_i.enable && (host_cmd_cfg_i.ring_tail != head));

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
