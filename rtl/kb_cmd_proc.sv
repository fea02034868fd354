module kb_cmd_proc
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kb_host_cfg_t    [    Clients-1:0] host_cmd_cfg_i,
    input  kb_host_cmd_t    [    Clients-1:0] host_cmd_pulse_i,
    input  kb_client_ctrl_t                   host_cmd_client_i,
    output kb_cmd_status_t  [    Clients-1:0] cmd_host_status_o,
    output logic                              cmd_dma_desc_valid_o,
    output logic            [   AxiAddrW-1:0] cmd_dma_desc_addr_o,
    output logic            [CmdReadLenW-1:0] cmd_dma_desc_len_o,
    output logic            [CmdReadTagW-1:0] cmd_dma_desc_tag_o,
    input  logic                              cmd_dma_desc_ready_i,
    input  logic                              dma_cmd_desc_valid_i,
    input  logic            [   AxiDataW-1:0] dma_cmd_desc_data_i,
    input  logic                              dma_cmd_desc_last_i,
    input  logic            [CmdReadTagW-1:0] dma_cmd_desc_tag_i,
    output logic            [LoadClasses-1:0] cmd_dma_load_valid_o,
    output kb_load_t        [LoadClasses-1:0] cmd_dma_load_o,
    input  logic            [LoadClasses-1:0] cmd_dma_load_ready_i,
    output logic                              cmd_dma_store_valid_o,
    output kb_store_t                         cmd_dma_store_o,
    input  logic                              cmd_dma_store_ready_i,
    output logic                              cmd_seq_compute_valid_o,
    output kb_compute_t                       cmd_seq_compute_o,
    input  logic                              cmd_seq_compute_ready_i,
    output logic                              cmd_vpu_post_valid_o,
    output kb_post_t                          cmd_vpu_post_o,
    input  logic                              cmd_vpu_post_ready_i,
    input  kb_events_t                        unit_cmd_events_i,
    input  logic                              dma_cmd_error_i,
    input  logic                              dma_cmd_error_write_i,
    input  logic                              dma_cmd_idle_i,
    input  kb_ecc_event_t                     spad_cmd_ecc_event_i,
    input  kb_ecc_event_t                     wspad_cmd_ecc_event_i,
    input  logic                              spad_cmd_init_busy_i,
    input  logic                              wspad_cmd_init_busy_i,
    output logic                              cmd_all_abort_o,
    output logic                              cmd_all_clear_o
);

  logic                            clear;

  // scratchpad ECC
  logic                            spad_sched_ue;
  logic                            wspad_sched_ue;
  logic                            spad_fetch_init_busy;

  // fetch to decode to walker
  logic                            fetch_decode_valid;
  kb_desc_t                        fetch_decode_desc;
  logic                            decode_fetch_ready;
  logic                            fetch_busy;
  logic                            decode_walk_valid;
  kb_layer_t                       decode_walk_layer;
  logic                            walk_decode_ready;

  // level table of an attention descriptor, beat by beat
  logic                            fetch_decode_table_valid;
  logic          [   AxiDataW-1:0] fetch_decode_table_data;

  // ROI records, read through the fetch unit's port
  logic                            roi_fetch_read_valid;
  logic          [   AxiAddrW-1:0] roi_fetch_read_addr;
  logic                            roi_fetch_read_slot;
  logic                            fetch_roi_read_ready;
  logic                            fetch_roi_beat_valid;
  logic                            fetch_roi_beat_slot;
  logic          [   AxiDataW-1:0] fetch_roi_beat_data;

  // record stream to the walker
  logic                            walk_roi_start;
  logic                            roi_walk_valid;
  kb_roi_rec_t                     roi_walk_rec;
  logic                            walk_roi_ready;

  // walker to scheduler
  logic                            walk_sched_start;
  logic                            walk_sched_irq_en;
  logic                            walk_sched_error;
  kb_err_e                         walk_sched_error_code;
  logic          [LoadClasses-1:0] walk_sched_load_valid;
  kb_load_t                        walk_sched_load;
  logic                            walk_sched_load_first;
  logic                            walk_sched_load_last;
  logic          [LoadClasses-1:0] sched_walk_load_ready;
  logic                            walk_sched_compute_valid;
  kb_compute_t                     walk_sched_compute;
  logic                            sched_walk_compute_ready;
  logic                            walk_sched_post_valid;
  kb_post_t                        walk_sched_post;
  logic                            sched_walk_post_ready;
  logic                            walk_sched_store_valid;
  kb_cmd_store_t                   walk_sched_store;
  logic                            sched_walk_store_ready;
  logic                            sched_walk_run;
  logic                            sched_walk_idle;
  logic                            sched_walk_room;
  logic                            sched_walk_o_post_queued;
  logic                            walk_busy;
  logic                            walk_sched_roi_error;
  logic          [    RoiIdxW-1:0] walk_sched_roi_index;

  // client arbiter
  kb_host_cfg_t                    client_fetch_cfg;
  logic          [   RingIdxW-1:0] client_fetch_head;
  logic                            client_fetch_hold;
  logic                            client_roi_hold;
  logic                            roi_run;
  logic                            client_walk_enable;
  logic                            client_walk_cut;
  kb_resume_t                      client_walk_resume;
  logic                            walk_client_cut;
  kb_resume_t                      walk_client_resume;
  logic          [    RoiIdxW-1:0] walk_roi_start_index;
  logic                            client_sched_abort;
  logic                            client_sched_clear;
  logic                            sched_client_complete;
  logic                            sched_client_irq_en;
  logic                            sched_client_busy;
  logic                            sched_client_idle;
  logic                            drain_client_active;
  logic                            drain_client_aborting;
  logic                            drain_client_error_event;
  kb_err_e                         drain_client_error_code;
  logic          [    RoiIdxW-1:0] drain_client_error_roi;
  logic                            drain_client_abort_event;

  assign cmd_all_clear_o = clear;

  // An uncorrectable read issued while a drain runs is reported by the host interface but
  // never stops the block, because its data is already being discarded.
  assign spad_sched_ue = spad_cmd_ecc_event_i.ue && !spad_cmd_ecc_event_i.drain;
  assign wspad_sched_ue = wspad_cmd_ecc_event_i.ue && !wspad_cmd_ecc_event_i.drain;
  assign spad_fetch_init_busy = spad_cmd_init_busy_i || wspad_cmd_init_busy_i;

  kb_cmd_client u_client (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .host_cmd_cfg_i            (host_cmd_cfg_i),
      .host_cmd_pulse_i          (host_cmd_pulse_i),
      .host_cmd_client_i         (host_cmd_client_i),
      .cmd_host_status_o         (cmd_host_status_o),
      .spad_client_init_busy_i   (spad_fetch_init_busy),
      .client_fetch_cfg_o        (client_fetch_cfg),
      .client_fetch_head_o       (client_fetch_head),
      .client_fetch_hold_o       (client_fetch_hold),
      .fetch_client_busy_i       (fetch_busy),
      .cmd_dma_desc_valid_i      (cmd_dma_desc_valid_o),
      .dma_cmd_idle_i            (dma_cmd_idle_i),
      .client_roi_hold_o         (client_roi_hold),
      .client_walk_enable_o      (client_walk_enable),
      .client_walk_cut_o         (client_walk_cut),
      .client_walk_resume_o      (client_walk_resume),
      .walk_client_start_i       (walk_sched_start),
      .walk_client_cut_i         (walk_client_cut),
      .walk_client_resume_i      (walk_client_resume),
      .walk_client_busy_i        (walk_busy),
      .client_sched_abort_o      (client_sched_abort),
      .client_sched_clear_o      (client_sched_clear),
      .sched_client_run_i        (sched_walk_run),
      .sched_client_complete_i   (sched_client_complete),
      .sched_client_irq_en_i     (sched_client_irq_en),
      .sched_client_busy_i       (sched_client_busy),
      .sched_client_idle_i       (sched_client_idle),
      .drain_client_active_i     (drain_client_active),
      .drain_client_aborting_i   (drain_client_aborting),
      .drain_client_error_event_i(drain_client_error_event),
      .drain_client_error_code_i (drain_client_error_code),
      .drain_client_error_roi_i  (drain_client_error_roi),
      .drain_client_abort_event_i(drain_client_abort_event)
  );

  kb_cmd_fetch u_fetch (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (clear),
      .client_fetch_cfg_i        (client_fetch_cfg),
      .client_fetch_head_i       (client_fetch_head),
      .client_fetch_hold_i       (client_fetch_hold),
      .sched_fetch_run_i         (sched_walk_run),
      .spad_fetch_init_busy_i    (spad_fetch_init_busy),
      .cmd_dma_desc_valid_o      (cmd_dma_desc_valid_o),
      .cmd_dma_desc_addr_o       (cmd_dma_desc_addr_o),
      .cmd_dma_desc_len_o        (cmd_dma_desc_len_o),
      .cmd_dma_desc_tag_o        (cmd_dma_desc_tag_o),
      .cmd_dma_desc_ready_i      (cmd_dma_desc_ready_i),
      .dma_cmd_desc_valid_i      (dma_cmd_desc_valid_i),
      .dma_cmd_desc_data_i       (dma_cmd_desc_data_i),
      .dma_cmd_desc_last_i       (dma_cmd_desc_last_i),
      .dma_cmd_desc_tag_i        (dma_cmd_desc_tag_i),
      .roi_fetch_read_valid_i    (roi_fetch_read_valid),
      .roi_fetch_read_addr_i     (roi_fetch_read_addr),
      .roi_fetch_read_slot_i     (roi_fetch_read_slot),
      .fetch_roi_read_ready_o    (fetch_roi_read_ready),
      .fetch_roi_beat_valid_o    (fetch_roi_beat_valid),
      .fetch_roi_beat_slot_o     (fetch_roi_beat_slot),
      .fetch_roi_beat_data_o     (fetch_roi_beat_data),
      .fetch_decode_valid_o      (fetch_decode_valid),
      .fetch_decode_desc_o       (fetch_decode_desc),
      .decode_fetch_ready_i      (decode_fetch_ready),
      .fetch_decode_table_valid_o(fetch_decode_table_valid),
      .fetch_decode_table_data_o (fetch_decode_table_data),
      .fetch_busy_o              (fetch_busy)
  );

  kb_cmd_decode u_decode (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (clear),
      .fetch_decode_valid_i      (fetch_decode_valid),
      .fetch_decode_desc_i       (fetch_decode_desc),
      .decode_fetch_ready_o      (decode_fetch_ready),
      .fetch_decode_table_valid_i(fetch_decode_table_valid),
      .fetch_decode_table_data_i (fetch_decode_table_data),
      .decode_walk_valid_o       (decode_walk_valid),
      .decode_walk_layer_o       (decode_walk_layer),
      .walk_decode_ready_i       (walk_decode_ready)
  );

  // Record reads stop once a cut or ended layer no longer needs them during a switch.
  assign roi_run = sched_walk_run && !client_roi_hold;

  kb_cmd_roi_fetch u_roi_fetch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_all_clear_i       (clear),
      .sched_roi_run_i       (roi_run),
      .walk_roi_start_i      (walk_roi_start),
      .walk_roi_start_index_i(walk_roi_start_index),
      .walk_roi_layer_i      (decode_walk_layer),
      .roi_fetch_read_valid_o(roi_fetch_read_valid),
      .roi_fetch_read_addr_o (roi_fetch_read_addr),
      .roi_fetch_read_slot_o (roi_fetch_read_slot),
      .fetch_roi_read_ready_i(fetch_roi_read_ready),
      .fetch_roi_beat_valid_i(fetch_roi_beat_valid),
      .fetch_roi_beat_slot_i (fetch_roi_beat_slot),
      .fetch_roi_beat_data_i (fetch_roi_beat_data),
      .roi_walk_valid_o      (roi_walk_valid),
      .roi_walk_rec_o        (roi_walk_rec),
      .walk_roi_ready_i      (walk_roi_ready)
  );

  kb_cmd_walker u_walker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (clear),
      .client_walk_enable_i      (client_walk_enable),
      .client_walk_cut_i         (client_walk_cut),
      .client_walk_resume_i      (client_walk_resume),
      .walk_client_cut_o         (walk_client_cut),
      .walk_client_resume_o      (walk_client_resume),
      .walk_roi_start_index_o    (walk_roi_start_index),
      .decode_walk_valid_i       (decode_walk_valid),
      .decode_walk_layer_i       (decode_walk_layer),
      .walk_decode_ready_o       (walk_decode_ready),
      .sched_walk_run_i          (sched_walk_run),
      .sched_walk_idle_i         (sched_walk_idle),
      .sched_walk_room_i         (sched_walk_room),
      .sched_walk_o_post_queued_i(sched_walk_o_post_queued),
      .walk_sched_start_o        (walk_sched_start),
      .walk_sched_irq_en_o       (walk_sched_irq_en),
      .walk_sched_error_o        (walk_sched_error),
      .walk_sched_error_code_o   (walk_sched_error_code),
      .walk_sched_roi_error_o    (walk_sched_roi_error),
      .walk_sched_roi_index_o    (walk_sched_roi_index),
      .walk_roi_start_o          (walk_roi_start),
      .roi_walk_valid_i          (roi_walk_valid),
      .roi_walk_rec_i            (roi_walk_rec),
      .walk_roi_ready_o          (walk_roi_ready),
      .walk_sched_load_valid_o   (walk_sched_load_valid),
      .walk_sched_load_o         (walk_sched_load),
      .walk_sched_load_first_o   (walk_sched_load_first),
      .walk_sched_load_last_o    (walk_sched_load_last),
      .sched_walk_load_ready_i   (sched_walk_load_ready),
      .walk_sched_compute_valid_o(walk_sched_compute_valid),
      .walk_sched_compute_o      (walk_sched_compute),
      .sched_walk_compute_ready_i(sched_walk_compute_ready),
      .walk_sched_post_valid_o   (walk_sched_post_valid),
      .walk_sched_post_o         (walk_sched_post),
      .sched_walk_post_ready_i   (sched_walk_post_ready),
      .walk_sched_store_valid_o  (walk_sched_store_valid),
      .walk_sched_store_o        (walk_sched_store),
      .sched_walk_store_ready_i  (sched_walk_store_ready),
      .walk_busy_o               (walk_busy)
  );

  kb_cmd_sched u_sched (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .client_sched_abort_i      (client_sched_abort),
      .client_sched_clear_i      (client_sched_clear),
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
      .walk_sched_start_i        (walk_sched_start),
      .walk_sched_irq_en_i       (walk_sched_irq_en),
      .walk_sched_error_i        (walk_sched_error),
      .walk_sched_error_code_i   (walk_sched_error_code),
      .walk_sched_roi_error_i    (walk_sched_roi_error),
      .walk_sched_roi_index_i    (walk_sched_roi_index),
      .walk_sched_load_valid_i   (walk_sched_load_valid),
      .walk_sched_load_i         (walk_sched_load),
      .walk_sched_load_first_i   (walk_sched_load_first),
      .walk_sched_load_last_i    (walk_sched_load_last),
      .sched_walk_load_ready_o   (sched_walk_load_ready),
      .walk_sched_compute_valid_i(walk_sched_compute_valid),
      .walk_sched_compute_i      (walk_sched_compute),
      .sched_walk_compute_ready_o(sched_walk_compute_ready),
      .walk_sched_post_valid_i   (walk_sched_post_valid),
      .walk_sched_post_i         (walk_sched_post),
      .sched_walk_post_ready_o   (sched_walk_post_ready),
      .walk_sched_store_valid_i  (walk_sched_store_valid),
      .walk_sched_store_i        (walk_sched_store),
      .sched_walk_store_ready_o  (sched_walk_store_ready),
      .sched_walk_run_o          (sched_walk_run),
      .sched_walk_idle_o         (sched_walk_idle),
      .sched_walk_room_o         (sched_walk_room),
      .sched_walk_o_post_queued_o(sched_walk_o_post_queued),
      .cmd_dma_desc_valid_i      (cmd_dma_desc_valid_o),
      .cmd_dma_desc_ready_i      (cmd_dma_desc_ready_i),
      .cmd_dma_load_valid_o      (cmd_dma_load_valid_o),
      .cmd_dma_load_o            (cmd_dma_load_o),
      .cmd_dma_load_ready_i      (cmd_dma_load_ready_i),
      .cmd_dma_store_valid_o     (cmd_dma_store_valid_o),
      .cmd_dma_store_o           (cmd_dma_store_o),
      .cmd_dma_store_ready_i     (cmd_dma_store_ready_i),
      .cmd_seq_compute_valid_o   (cmd_seq_compute_valid_o),
      .cmd_seq_compute_o         (cmd_seq_compute_o),
      .cmd_seq_compute_ready_i   (cmd_seq_compute_ready_i),
      .cmd_vpu_post_valid_o      (cmd_vpu_post_valid_o),
      .cmd_vpu_post_o            (cmd_vpu_post_o),
      .cmd_vpu_post_ready_i      (cmd_vpu_post_ready_i),
      .unit_cmd_events_i         (unit_cmd_events_i),
      .dma_cmd_error_i           (dma_cmd_error_i),
      .dma_cmd_error_write_i     (dma_cmd_error_write_i),
      .dma_cmd_idle_i            (dma_cmd_idle_i),
      .spad_sched_ue_i           (spad_sched_ue),
      .wspad_sched_ue_i          (wspad_sched_ue),
      .cmd_all_abort_o           (cmd_all_abort_o),
      .cmd_all_clear_o           (clear)
  );

  // the host interface reports corrections and locations
  // verilator lint_off UNUSEDSIGNAL
  logic unused_events;
  assign unused_events = ^{
    spad_cmd_ecc_event_i.ce,
    spad_cmd_ecc_event_i.ce_count,
    spad_cmd_ecc_event_i.ce_loc,
    spad_cmd_ecc_event_i.ue_loc,
    wspad_cmd_ecc_event_i.ce,
    wspad_cmd_ecc_event_i.ce_count,
    wspad_cmd_ecc_event_i.ce_loc,
    wspad_cmd_ecc_event_i.ue_loc
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
