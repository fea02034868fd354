module kb_cmd_proc
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  kb_host_cfg_t                     host_cmd_cfg_i,
    input  kb_host_cmd_t                     host_cmd_pulse_i,
    output kb_cmd_status_t                   cmd_host_status_o,
    output logic                             cmd_dma_desc_valid_o,
    output logic           [   AxiAddrW-1:0] cmd_dma_desc_addr_o,
    input  logic                             cmd_dma_desc_ready_i,
    input  logic                             dma_cmd_desc_valid_i,
    input  logic           [   AxiDataW-1:0] dma_cmd_desc_data_i,
    input  logic                             dma_cmd_desc_last_i,
    output logic           [LoadClasses-1:0] cmd_dma_load_valid_o,
    output kb_load_t       [LoadClasses-1:0] cmd_dma_load_o,
    input  logic           [LoadClasses-1:0] cmd_dma_load_ready_i,
    output logic                             cmd_dma_store_valid_o,
    output kb_store_t                        cmd_dma_store_o,
    input  logic                             cmd_dma_store_ready_i,
    output logic                             cmd_seq_compute_valid_o,
    output kb_compute_t                      cmd_seq_compute_o,
    input  logic                             cmd_seq_compute_ready_i,
    output logic                             cmd_vpu_post_valid_o,
    output kb_post_t                         cmd_vpu_post_o,
    input  logic                             cmd_vpu_post_ready_i,
    input  kb_events_t                       unit_cmd_events_i,
    input  logic                             dma_cmd_error_i,
    input  logic                             dma_cmd_error_write_i,
    input  logic                             dma_cmd_idle_i,
    output logic                             cmd_all_abort_o,
    output logic                             cmd_all_clear_o
);

  logic                              clear;

  // fetch to decode to walker
  logic                              fetch_decode_valid;
  kb_desc_t                          fetch_decode_desc;
  logic                              decode_fetch_ready;
  logic                              fetch_busy;
  logic                              decode_walk_valid;
  kb_layer_t                         decode_walk_layer;
  logic                              walk_decode_ready;

  // level table of an attention descriptor
  kb_level_table_t                   fetch_decode_levels;

  // walker to scheduler
  logic                              walk_sched_start;
  logic                              walk_sched_irq_en;
  logic                              walk_sched_error;
  kb_err_e                           walk_sched_error_code;
  logic            [LoadClasses-1:0] walk_sched_load_valid;
  kb_load_t                          walk_sched_load;
  logic                              walk_sched_load_first;
  logic                              walk_sched_load_last;
  logic            [LoadClasses-1:0] sched_walk_load_ready;
  logic                              walk_sched_compute_valid;
  kb_compute_t                       walk_sched_compute;
  logic                              sched_walk_compute_ready;
  logic                              walk_sched_post_valid;
  kb_post_t                          walk_sched_post;
  logic                              sched_walk_post_ready;
  logic                              walk_sched_store_valid;
  kb_cmd_store_t                     walk_sched_store;
  logic                              sched_walk_store_ready;
  logic                              sched_walk_run;
  logic                              sched_walk_idle;
  logic                              sched_walk_room;
  logic                              sched_walk_o_post_queued;
  logic                              walk_busy;
  logic            [   RingIdxW-1:0] sched_fetch_head;
  logic                              walk_sched_roi_error;
  logic            [    RoiIdxW-1:0] walk_sched_roi_index;

  // ROI records, fetch to walker
  logic                              walk_roi_start;
  logic                              roi_walk_valid;
  kb_roi_rec_t                       roi_walk_rec;
  logic                              walk_roi_ready;

  assign cmd_all_clear_o = clear;

  // The record fetch is connected with its unit. Until then no record arrives.
  assign roi_walk_valid = 1'b0;
  assign roi_walk_rec = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_roi_fetch;
  assign unused_roi_fetch = ^{walk_roi_start, walk_roi_ready};
  // verilator lint_on UNUSEDSIGNAL

  kb_cmd_fetch u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cmd_all_clear_i      (clear),
      .host_cmd_cfg_i       (host_cmd_cfg_i),
      .host_cmd_ring_reset_i(host_cmd_pulse_i.ring_reset),
      .sched_fetch_run_i    (sched_walk_run),
      .sched_fetch_head_i   (sched_fetch_head),
      .cmd_dma_desc_valid_o (cmd_dma_desc_valid_o),
      .cmd_dma_desc_addr_o  (cmd_dma_desc_addr_o),
      .cmd_dma_desc_ready_i (cmd_dma_desc_ready_i),
      .dma_cmd_desc_valid_i (dma_cmd_desc_valid_i),
      .dma_cmd_desc_data_i  (dma_cmd_desc_data_i),
      .dma_cmd_desc_last_i  (dma_cmd_desc_last_i),
      .fetch_decode_valid_o (fetch_decode_valid),
      .fetch_decode_desc_o  (fetch_decode_desc),
      .fetch_decode_levels_o(fetch_decode_levels),
      .decode_fetch_ready_i (decode_fetch_ready),
      .fetch_busy_o         (fetch_busy)
  );

  kb_cmd_decode u_decode (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cmd_all_clear_i      (clear),
      .host_cmd_ring_reset_i(host_cmd_pulse_i.ring_reset),
      .fetch_decode_valid_i (fetch_decode_valid),
      .fetch_decode_desc_i  (fetch_decode_desc),
      .fetch_decode_levels_i(fetch_decode_levels),
      .decode_fetch_ready_o (decode_fetch_ready),
      .decode_walk_valid_o  (decode_walk_valid),
      .decode_walk_layer_o  (decode_walk_layer),
      .walk_decode_ready_i  (walk_decode_ready)
  );

  kb_cmd_walker u_walker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (clear),
      .host_cmd_enable_i         (host_cmd_cfg_i.enable),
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
      .host_cmd_ring_size_log2_i (host_cmd_cfg_i.ring_size_log2),
      .host_cmd_pulse_i          (host_cmd_pulse_i),
      .cmd_host_status_o         (cmd_host_status_o),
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
      .walk_busy_i               (walk_busy),
      .sched_fetch_head_o        (sched_fetch_head),
      .fetch_busy_i              (fetch_busy),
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
      .cmd_all_abort_o           (cmd_all_abort_o),
      .cmd_all_clear_o           (clear)
  );

endmodule
