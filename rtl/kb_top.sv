module kb_top
  import kb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    output logic [  AxiIdW-1:0] axi_awid_o,
    output logic [AxiAddrW-1:0] axi_awaddr_o,
    output logic [ AxiLenW-1:0] axi_awlen_o,
    output logic [         2:0] axi_awsize_o,
    output logic [         1:0] axi_awburst_o,
    output logic                axi_awlock_o,
    output logic [         3:0] axi_awcache_o,
    output logic [         2:0] axi_awprot_o,
    output logic                axi_awvalid_o,
    input  logic                axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    input  logic [  AxiIdW-1:0] axi_bid_i,
    input  logic [         1:0] axi_bresp_i,
    input  logic                axi_bvalid_i,
    output logic                axi_bready_o,
    output logic [  AxiIdW-1:0] axi_arid_o,
    output logic [AxiAddrW-1:0] axi_araddr_o,
    output logic [ AxiLenW-1:0] axi_arlen_o,
    output logic [         2:0] axi_arsize_o,
    output logic [         1:0] axi_arburst_o,
    output logic                axi_arlock_o,
    output logic [         3:0] axi_arcache_o,
    output logic [         2:0] axi_arprot_o,
    output logic                axi_arvalid_o,
    input  logic                axi_arready_i,
    input  logic [  AxiIdW-1:0] axi_rid_i,
    input  logic [AxiDataW-1:0] axi_rdata_i,
    input  logic [         1:0] axi_rresp_i,
    input  logic                axi_rlast_i,
    input  logic                axi_rvalid_i,
    output logic                axi_rready_o,

    output logic [Clients-1:0] irq_o,
    output logic               ecc_ce_o,
    output logic               ecc_ue_o
);

  logic                                                           rst_n;

  // host and command processor
  kb_host_cfg_t                   [    Clients-1:0]               host_cmd_cfg;
  kb_host_cmd_t                   [    Clients-1:0]               host_cmd_pulse;
  kb_client_ctrl_t                                                host_cmd_client;
  kb_cmd_status_t                 [    Clients-1:0]               cmd_host_status;
  logic                                                           mac_host_fire;

  // descriptor fetch
  logic                                                           cmd_dma_desc_valid;
  logic                           [   AxiAddrW-1:0]               cmd_dma_desc_addr;
  logic                           [CmdReadLenW-1:0]               cmd_dma_desc_len;
  logic                           [CmdReadTagW-1:0]               cmd_dma_desc_tag;
  logic                                                           dma_cmd_desc_ready;
  logic                                                           dma_cmd_desc_valid;
  logic                           [   AxiDataW-1:0]               dma_cmd_desc_data;
  logic                                                           dma_cmd_desc_last;
  logic                           [CmdReadTagW-1:0]               dma_cmd_desc_tag;

  // instructions
  logic                           [LoadClasses-1:0]               cmd_dma_load_valid;
  kb_load_t                       [LoadClasses-1:0]               cmd_dma_load;
  logic                           [LoadClasses-1:0]               dma_cmd_load_ready;
  logic                           [LoadClasses-1:0]               dma_cmd_load_done;
  logic                                                           cmd_dma_store_valid;
  kb_store_t                                                      cmd_dma_store;
  logic                                                           dma_cmd_store_ready;
  logic                                                           dma_cmd_store_done;
  logic                                                           cmd_seq_compute_valid;
  kb_compute_t                                                    cmd_seq_compute;
  logic                                                           cmd_seq_compute_ready;
  logic                                                           cmd_vpu_post_valid;
  kb_post_t                                                       cmd_vpu_post;
  logic                                                           cmd_vpu_post_ready;

  // errors, abort and clear
  logic                                                           dma_cmd_error;
  logic                                                           dma_cmd_error_write;
  logic                                                           dma_cmd_idle;
  logic                                                           cmd_all_abort;
  logic                                                           cmd_all_clear;

  // token events
  kb_events_t                                                     unit_cmd_events;
  logic                                                           gather_cmd_a_free;
  logic                                                           gather_cmd_a_free_buffer;
  logic                                                           seq_cmd_w_free;
  logic                                                           seq_cmd_w_free_buffer;
  logic                                                           acc_cmd_c_ready;
  logic                                                           acc_cmd_c_ready_buffer;
  logic                                                           vpu_cmd_c_free;
  logic                                                           vpu_cmd_c_free_buffer;
  logic                                                           vpu_cmd_p_free;
  logic                                                           vpu_cmd_p_free_buffer;
  logic                                                           vpu_cmd_o_ready;
  logic                                                           agen_cmd_o_free;
  logic                                                           agen_cmd_o_free_half;
  // offsets and performance events
  logic                                                           vpu_agen_ofs_wr_valid;
  kb_ofs_wr_t                                                     vpu_agen_ofs_wr;
  kb_gather_pkg::kb_deform_step_t                                 seq_agen_deform;
  kb_attn_step_t                                                  seq_agen_attn;
  logic                                                           seq_agen_ref_req_valid;
  kb_ref_request_t                                                seq_agen_ref_req;
  logic                                                           seq_agen_ref_req_ready;
  logic                                                           agen_seq_ref_valid;
  kb_ref_point_t                                                  agen_seq_ref;
  logic                                                           agen_seq_ref_ready;
  kb_gather_pkg::kb_gather_line_t                                 agen_gather_line;
  kb_stall_t                                                      gather_host_stall;
  logic                           [            4:0]               dma_host_reads;

  // scratchpad ECC
  kb_ecc_inject_t                                                 host_spad_inject;
  kb_ecc_taken_t                                                  spad_host_inject_taken;
  kb_ecc_taken_t                                                  wspad_host_inject_taken;
  kb_ecc_event_t                                                  spad_all_ecc_event;
  kb_ecc_event_t                                                  wspad_all_ecc_event;
  logic                                                           spad_all_init_busy;
  logic                                                           wspad_all_init_busy;

  // on-chip writes from the DMA
  logic                                                           dma_spad_wr_valid;
  kb_dma_wr_t                                                     dma_spad_wr;

  // store stream
  logic                                                           vpu_dma_store_valid;
  kb_store_word_t                                                 vpu_dma_store;
  logic                                                           vpu_dma_store_ready;

  // gather line reads
  logic                                                           gather_dma_line_valid;
  logic                           [   AxiAddrW-1:0]               gather_dma_line_addr;
  logic                                                           gather_dma_line_beats;
  logic                           [            5:0]               gather_dma_line_tag;
  logic                                                           gather_dma_line_ready;
  logic                                                           dma_gather_line_valid;
  logic                           [            5:0]               dma_gather_line_tag;
  logic                                                           dma_gather_line_beat;
  logic                           [   AxiDataW-1:0]               dma_gather_line_data;

  // compute pipeline
  logic                                                           seq_agen_step_valid;
  kb_step_t                                                       seq_agen_step;
  logic                                                           seq_agen_step_ready;
  logic                                                           agen_gather_sample_valid;
  kb_sample_t                                                     agen_gather_sample;
  logic                                                           agen_gather_sample_ready;
  logic                                                           gather_spad_rd_valid;
  logic                                                           gather_spad_rd_buffer;
  kb_act_lane_t                   [            3:0]               gather_spad_rd_lane;
  logic                           [            3:0][ActWordW-1:0] spad_gather_rd_data;
  logic                                                           gather_interp_frac_valid;
  kb_blend_frac_t                                                 gather_interp_frac;
  logic                                                           gather_interp_valid;
  kb_blend_in_t                                                   gather_interp;
  logic                                                           interp_mac_valid;
  kb_act_vec_t                                                    interp_mac;
  logic                                                           seq_gather_wgt_ready;
  logic                                                           gather_seq_pass_pop;

  // weights
  logic                                                           seq_wspad_rd_valid;
  logic                                                           seq_wspad_rd_buffer;
  logic                           [   WgtAddrW-1:0]               seq_wspad_rd_addr;
  logic                           [   WgtWordW-1:0]               wspad_seq_rd_data;
  logic                                                           seq_mac_shadow_we;
  logic                           [            3:0]               seq_mac_shadow_row;
  logic                           [   WgtWordW-1:0]               seq_mac_shadow_data;
  logic                                                           mac_seq_swap;

  // accumulator
  logic                                                           mac_acc_read_valid;
  kb_acc_read_t                                                   mac_acc_read;
  logic                                                           mac_acc_csa_valid;
  kb_acc_csa_t                                                    mac_acc_csa;
  logic                                                           vpu_acc_rd_valid;
  logic                                                           vpu_acc_rd_buffer;
  logic                           [     PixelW-1:0]               vpu_acc_rd_pixel;
  logic                           [  ArrayCols-1:0][    AccW-1:0] acc_vpu_rd_data;

  kb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  kb_host_if u_host_if (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .apb_psel_i               (apb_psel_i),
      .apb_penable_i            (apb_penable_i),
      .apb_pwrite_i             (apb_pwrite_i),
      .apb_paddr_i              (apb_paddr_i),
      .apb_pwdata_i             (apb_pwdata_i),
      .apb_pstrb_i              (apb_pstrb_i),
      .apb_pprot_i              (apb_pprot_i),
      .apb_prdata_o             (apb_prdata_o),
      .apb_pready_o             (apb_pready_o),
      .apb_pslverr_o            (apb_pslverr_o),
      .host_cmd_cfg_o           (host_cmd_cfg),
      .host_cmd_pulse_o         (host_cmd_pulse),
      .host_cmd_client_o        (host_cmd_client),
      .cmd_host_status_i        (cmd_host_status),
      .mac_host_fire_i          (mac_host_fire),
      .gather_host_stall_i      (gather_host_stall),
      .dma_host_reads_i         (dma_host_reads),
      .spad_host_init_busy_i    (spad_all_init_busy),
      .wspad_host_init_busy_i   (wspad_all_init_busy),
      .spad_host_ecc_event_i    (spad_all_ecc_event),
      .wspad_host_ecc_event_i   (wspad_all_ecc_event),
      .host_spad_inject_o       (host_spad_inject),
      .spad_host_inject_taken_i (spad_host_inject_taken),
      .wspad_host_inject_taken_i(wspad_host_inject_taken),
      .irq_o                    (irq_o),
      .ecc_ce_o                 (ecc_ce_o),
      .ecc_ue_o                 (ecc_ue_o)
  );

  // token events
  always_comb begin
    unit_cmd_events                = '0;
    unit_cmd_events.load_done      = dma_cmd_load_done;
    unit_cmd_events.a_free         = gather_cmd_a_free;
    unit_cmd_events.a_free_buffer  = gather_cmd_a_free_buffer;
    unit_cmd_events.w_free         = seq_cmd_w_free;
    unit_cmd_events.w_free_buffer  = seq_cmd_w_free_buffer;
    unit_cmd_events.c_ready        = acc_cmd_c_ready;
    unit_cmd_events.c_ready_buffer = acc_cmd_c_ready_buffer;
    unit_cmd_events.c_free         = vpu_cmd_c_free;
    unit_cmd_events.c_free_buffer  = vpu_cmd_c_free_buffer;
    unit_cmd_events.p_free         = vpu_cmd_p_free;
    unit_cmd_events.p_free_buffer  = vpu_cmd_p_free_buffer;
    unit_cmd_events.o_ready        = vpu_cmd_o_ready;
    unit_cmd_events.o_free         = agen_cmd_o_free;
    unit_cmd_events.o_free_half    = agen_cmd_o_free_half;
    unit_cmd_events.store_done     = dma_cmd_store_done;
  end


  kb_cmd_proc u_cmd_proc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .host_cmd_cfg_i         (host_cmd_cfg),
      .host_cmd_pulse_i       (host_cmd_pulse),
      .host_cmd_client_i      (host_cmd_client),
      .cmd_host_status_o      (cmd_host_status),
      .cmd_dma_desc_valid_o   (cmd_dma_desc_valid),
      .cmd_dma_desc_addr_o    (cmd_dma_desc_addr),
      .cmd_dma_desc_len_o     (cmd_dma_desc_len),
      .cmd_dma_desc_tag_o     (cmd_dma_desc_tag),
      .cmd_dma_desc_ready_i   (dma_cmd_desc_ready),
      .dma_cmd_desc_valid_i   (dma_cmd_desc_valid),
      .dma_cmd_desc_data_i    (dma_cmd_desc_data),
      .dma_cmd_desc_last_i    (dma_cmd_desc_last),
      .dma_cmd_desc_tag_i     (dma_cmd_desc_tag),
      .cmd_dma_load_valid_o   (cmd_dma_load_valid),
      .cmd_dma_load_o         (cmd_dma_load),
      .cmd_dma_load_ready_i   (dma_cmd_load_ready),
      .cmd_dma_store_valid_o  (cmd_dma_store_valid),
      .cmd_dma_store_o        (cmd_dma_store),
      .cmd_dma_store_ready_i  (dma_cmd_store_ready),
      .cmd_seq_compute_valid_o(cmd_seq_compute_valid),
      .cmd_seq_compute_o      (cmd_seq_compute),
      .cmd_seq_compute_ready_i(cmd_seq_compute_ready),
      .cmd_vpu_post_valid_o   (cmd_vpu_post_valid),
      .cmd_vpu_post_o         (cmd_vpu_post),
      .cmd_vpu_post_ready_i   (cmd_vpu_post_ready),
      .unit_cmd_events_i      (unit_cmd_events),
      .dma_cmd_error_i        (dma_cmd_error),
      .dma_cmd_error_write_i  (dma_cmd_error_write),
      .dma_cmd_idle_i         (dma_cmd_idle),
      .spad_cmd_ecc_event_i   (spad_all_ecc_event),
      .wspad_cmd_ecc_event_i  (wspad_all_ecc_event),
      .spad_cmd_init_busy_i   (spad_all_init_busy),
      .wspad_cmd_init_busy_i  (wspad_all_init_busy),
      .cmd_all_abort_o        (cmd_all_abort),
      .cmd_all_clear_o        (cmd_all_clear)
  );

  kb_dma u_dma (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_all_abort_i        (cmd_all_abort),
      .cmd_all_clear_i        (cmd_all_clear),
      .axi_awid_o             (axi_awid_o),
      .axi_awaddr_o           (axi_awaddr_o),
      .axi_awlen_o            (axi_awlen_o),
      .axi_awsize_o           (axi_awsize_o),
      .axi_awburst_o          (axi_awburst_o),
      .axi_awlock_o           (axi_awlock_o),
      .axi_awcache_o          (axi_awcache_o),
      .axi_awprot_o           (axi_awprot_o),
      .axi_awvalid_o          (axi_awvalid_o),
      .axi_awready_i          (axi_awready_i),
      .axi_wdata_o            (axi_wdata_o),
      .axi_wstrb_o            (axi_wstrb_o),
      .axi_wlast_o            (axi_wlast_o),
      .axi_wvalid_o           (axi_wvalid_o),
      .axi_wready_i           (axi_wready_i),
      .axi_bid_i              (axi_bid_i),
      .axi_bresp_i            (axi_bresp_i),
      .axi_bvalid_i           (axi_bvalid_i),
      .axi_bready_o           (axi_bready_o),
      .axi_arid_o             (axi_arid_o),
      .axi_araddr_o           (axi_araddr_o),
      .axi_arlen_o            (axi_arlen_o),
      .axi_arsize_o           (axi_arsize_o),
      .axi_arburst_o          (axi_arburst_o),
      .axi_arlock_o           (axi_arlock_o),
      .axi_arcache_o          (axi_arcache_o),
      .axi_arprot_o           (axi_arprot_o),
      .axi_arvalid_o          (axi_arvalid_o),
      .axi_arready_i          (axi_arready_i),
      .axi_rid_i              (axi_rid_i),
      .axi_rdata_i            (axi_rdata_i),
      .axi_rresp_i            (axi_rresp_i),
      .axi_rlast_i            (axi_rlast_i),
      .axi_rvalid_i           (axi_rvalid_i),
      .axi_rready_o           (axi_rready_o),
      .cmd_dma_desc_valid_i   (cmd_dma_desc_valid),
      .cmd_dma_desc_addr_i    (cmd_dma_desc_addr),
      .cmd_dma_desc_len_i     (cmd_dma_desc_len),
      .cmd_dma_desc_tag_i     (cmd_dma_desc_tag),
      .dma_cmd_desc_ready_o   (dma_cmd_desc_ready),
      .dma_cmd_desc_valid_o   (dma_cmd_desc_valid),
      .dma_cmd_desc_data_o    (dma_cmd_desc_data),
      .dma_cmd_desc_last_o    (dma_cmd_desc_last),
      .dma_cmd_desc_tag_o     (dma_cmd_desc_tag),
      .cmd_dma_load_valid_i   (cmd_dma_load_valid),
      .cmd_dma_load_i         (cmd_dma_load),
      .dma_cmd_load_ready_o   (dma_cmd_load_ready),
      .dma_cmd_load_done_o    (dma_cmd_load_done),
      .cmd_dma_store_valid_i  (cmd_dma_store_valid),
      .cmd_dma_store_i        (cmd_dma_store),
      .dma_cmd_store_ready_o  (dma_cmd_store_ready),
      .vpu_dma_store_valid_i  (vpu_dma_store_valid),
      .vpu_dma_store_i        (vpu_dma_store),
      .vpu_dma_store_ready_o  (vpu_dma_store_ready),
      .dma_cmd_store_done_o   (dma_cmd_store_done),
      .gather_dma_line_valid_i(gather_dma_line_valid),
      .gather_dma_line_addr_i (gather_dma_line_addr),
      .gather_dma_line_beats_i(gather_dma_line_beats),
      .gather_dma_line_tag_i  (gather_dma_line_tag),
      .gather_dma_line_ready_o(gather_dma_line_ready),
      .dma_gather_line_valid_o(dma_gather_line_valid),
      .dma_gather_line_tag_o  (dma_gather_line_tag),
      .dma_gather_line_beat_o (dma_gather_line_beat),
      .dma_gather_line_data_o (dma_gather_line_data),
      .dma_spad_wr_valid_o    (dma_spad_wr_valid),
      .dma_spad_wr_o          (dma_spad_wr),
      .dma_cmd_error_o        (dma_cmd_error),
      .dma_cmd_error_write_o  (dma_cmd_error_write),
      .dma_cmd_idle_o         (dma_cmd_idle),
      .dma_host_reads_o       (dma_host_reads)
  );

  kb_act_spad u_act_spad (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .dma_spad_wr_valid_i     (dma_spad_wr_valid),
      .dma_spad_wr_i           (dma_spad_wr),
      .gather_spad_rd_valid_i  (gather_spad_rd_valid),
      .gather_spad_rd_buffer_i (gather_spad_rd_buffer),
      .gather_spad_rd_lane_i   (gather_spad_rd_lane),
      .spad_gather_rd_data_o   (spad_gather_rd_data),
      .cmd_spad_draining_i     (cmd_all_abort),
      .host_spad_inject_i      (host_spad_inject),
      .spad_host_inject_taken_o(spad_host_inject_taken),
      .spad_all_ecc_event_o    (spad_all_ecc_event),
      .spad_all_init_busy_o    (spad_all_init_busy)
  );

  kb_wgt_spad u_wgt_spad (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .dma_spad_wr_valid_i      (dma_spad_wr_valid),
      .dma_spad_wr_i            (dma_spad_wr),
      .seq_wspad_rd_valid_i     (seq_wspad_rd_valid),
      .seq_wspad_rd_buffer_i    (seq_wspad_rd_buffer),
      .seq_wspad_rd_addr_i      (seq_wspad_rd_addr),
      .wspad_seq_rd_data_o      (wspad_seq_rd_data),
      .cmd_wspad_draining_i     (cmd_all_abort),
      .host_wspad_inject_i      (host_spad_inject),
      .wspad_host_inject_taken_o(wspad_host_inject_taken),
      .wspad_all_ecc_event_o    (wspad_all_ecc_event),
      .wspad_all_init_busy_o    (wspad_all_init_busy)
  );

  kb_tile_seq u_tile_seq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .cmd_all_clear_i         (cmd_all_clear),
      .cmd_seq_compute_valid_i (cmd_seq_compute_valid),
      .cmd_seq_compute_i       (cmd_seq_compute),
      .cmd_seq_compute_ready_o (cmd_seq_compute_ready),
      .seq_agen_step_valid_o   (seq_agen_step_valid),
      .seq_agen_step_o         (seq_agen_step),
      .seq_agen_deform_o       (seq_agen_deform),
      .seq_agen_attn_o         (seq_agen_attn),
      .seq_agen_step_ready_i   (seq_agen_step_ready),
      .seq_agen_ref_req_valid_o(seq_agen_ref_req_valid),
      .seq_agen_ref_req_o      (seq_agen_ref_req),
      .seq_agen_ref_req_ready_i(seq_agen_ref_req_ready),
      .agen_seq_ref_valid_i    (agen_seq_ref_valid),
      .agen_seq_ref_i          (agen_seq_ref),
      .agen_seq_ref_ready_o    (agen_seq_ref_ready),
      .seq_wspad_rd_valid_o    (seq_wspad_rd_valid),
      .seq_wspad_rd_buffer_o   (seq_wspad_rd_buffer),
      .seq_wspad_rd_addr_o     (seq_wspad_rd_addr),
      .wspad_seq_rd_data_i     (wspad_seq_rd_data),
      .seq_mac_shadow_we_o     (seq_mac_shadow_we),
      .seq_mac_shadow_row_o    (seq_mac_shadow_row),
      .seq_mac_shadow_data_o   (seq_mac_shadow_data),
      .mac_seq_swap_i          (mac_seq_swap),
      .seq_gather_wgt_ready_o  (seq_gather_wgt_ready),
      .gather_seq_pass_pop_i   (gather_seq_pass_pop),
      .seq_cmd_w_free_o        (seq_cmd_w_free),
      .seq_cmd_w_free_buffer_o (seq_cmd_w_free_buffer)
  );

  kb_agen u_agen (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (cmd_all_clear),
      .seq_agen_step_valid_i     (seq_agen_step_valid),
      .seq_agen_step_i           (seq_agen_step),
      .seq_agen_deform_i         (seq_agen_deform),
      .seq_agen_attn_i           (seq_agen_attn),
      .seq_agen_step_ready_o     (seq_agen_step_ready),
      .seq_agen_ref_req_valid_i  (seq_agen_ref_req_valid),
      .seq_agen_ref_req_i        (seq_agen_ref_req),
      .seq_agen_ref_req_ready_o  (seq_agen_ref_req_ready),
      .agen_seq_ref_valid_o      (agen_seq_ref_valid),
      .agen_seq_ref_o            (agen_seq_ref),
      .agen_seq_ref_ready_i      (agen_seq_ref_ready),
      .agen_gather_sample_valid_o(agen_gather_sample_valid),
      .agen_gather_sample_o      (agen_gather_sample),
      .agen_gather_line_o        (agen_gather_line),
      .agen_gather_sample_ready_i(agen_gather_sample_ready),
      .dma_spad_wr_valid_i       (dma_spad_wr_valid),
      .dma_spad_wr_i             (dma_spad_wr),
      .vpu_agen_ofs_wr_valid_i   (vpu_agen_ofs_wr_valid),
      .vpu_agen_ofs_wr_i         (vpu_agen_ofs_wr),
      .agen_cmd_o_free_o         (agen_cmd_o_free),
      .agen_cmd_o_free_half_o    (agen_cmd_o_free_half)
  );

  kb_gather u_gather (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (cmd_all_clear),
      .cmd_all_abort_i           (cmd_all_abort),
      .agen_gather_sample_valid_i(agen_gather_sample_valid),
      .agen_gather_sample_i      (agen_gather_sample),
      .agen_gather_line_i        (agen_gather_line),
      .agen_gather_sample_ready_o(agen_gather_sample_ready),
      .gather_spad_rd_valid_o    (gather_spad_rd_valid),
      .gather_spad_rd_buffer_o   (gather_spad_rd_buffer),
      .gather_spad_rd_lane_o     (gather_spad_rd_lane),
      .spad_gather_rd_data_i     (spad_gather_rd_data),
      .gather_interp_frac_valid_o(gather_interp_frac_valid),
      .gather_interp_frac_o      (gather_interp_frac),
      .gather_interp_valid_o     (gather_interp_valid),
      .gather_interp_o           (gather_interp),
      .seq_gather_wgt_ready_i    (seq_gather_wgt_ready),
      .gather_seq_pass_pop_o     (gather_seq_pass_pop),
      .gather_cmd_a_free_o       (gather_cmd_a_free),
      .gather_cmd_a_free_buffer_o(gather_cmd_a_free_buffer),
      .gather_dma_line_valid_o   (gather_dma_line_valid),
      .gather_dma_line_addr_o    (gather_dma_line_addr),
      .gather_dma_line_beats_o   (gather_dma_line_beats),
      .gather_dma_line_tag_o     (gather_dma_line_tag),
      .gather_dma_line_ready_i   (gather_dma_line_ready),
      .dma_gather_line_valid_i   (dma_gather_line_valid),
      .dma_gather_line_tag_i     (dma_gather_line_tag),
      .dma_gather_line_beat_i    (dma_gather_line_beat),
      .dma_gather_line_data_i    (dma_gather_line_data),
      .gather_host_stall_o       (gather_host_stall)
  );

  kb_interp u_interp (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .cmd_all_clear_i           (cmd_all_clear),
      .gather_interp_frac_valid_i(gather_interp_frac_valid),
      .gather_interp_frac_i      (gather_interp_frac),
      .gather_interp_valid_i     (gather_interp_valid),
      .gather_interp_i           (gather_interp),
      .interp_mac_valid_o        (interp_mac_valid),
      .interp_mac_o              (interp_mac)
  );

  kb_mac_array u_mac_array (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .cmd_all_clear_i      (cmd_all_clear),
      .interp_mac_valid_i   (interp_mac_valid),
      .interp_mac_i         (interp_mac),
      .seq_mac_shadow_we_i  (seq_mac_shadow_we),
      .seq_mac_shadow_row_i (seq_mac_shadow_row),
      .seq_mac_shadow_data_i(seq_mac_shadow_data),
      .mac_seq_swap_o       (mac_seq_swap),
      .mac_acc_read_valid_o (mac_acc_read_valid),
      .mac_acc_read_o       (mac_acc_read),
      .mac_acc_csa_valid_o  (mac_acc_csa_valid),
      .mac_acc_csa_o        (mac_acc_csa),
      .mac_host_fire_o      (mac_host_fire)
  );

  kb_accum u_accum (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .cmd_all_clear_i         (cmd_all_clear),
      .mac_acc_read_valid_i    (mac_acc_read_valid),
      .mac_acc_read_i          (mac_acc_read),
      .mac_acc_csa_valid_i     (mac_acc_csa_valid),
      .mac_acc_csa_i           (mac_acc_csa),
      .vpu_acc_rd_valid_i      (vpu_acc_rd_valid),
      .vpu_acc_rd_buffer_i     (vpu_acc_rd_buffer),
      .vpu_acc_rd_pixel_i      (vpu_acc_rd_pixel),
      .acc_vpu_rd_data_o       (acc_vpu_rd_data),
      .acc_cmd_c_ready_o       (acc_cmd_c_ready),
      .acc_cmd_c_ready_buffer_o(acc_cmd_c_ready_buffer)
  );

  kb_vpu u_vpu (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cmd_all_clear_i        (cmd_all_clear),
      .cmd_vpu_post_valid_i   (cmd_vpu_post_valid),
      .cmd_vpu_post_i         (cmd_vpu_post),
      .cmd_vpu_post_ready_o   (cmd_vpu_post_ready),
      .dma_spad_wr_valid_i    (dma_spad_wr_valid),
      .dma_spad_wr_i          (dma_spad_wr),
      .vpu_acc_rd_valid_o     (vpu_acc_rd_valid),
      .vpu_acc_rd_buffer_o    (vpu_acc_rd_buffer),
      .vpu_acc_rd_pixel_o     (vpu_acc_rd_pixel),
      .acc_vpu_rd_data_i      (acc_vpu_rd_data),
      .vpu_dma_store_valid_o  (vpu_dma_store_valid),
      .vpu_dma_store_o        (vpu_dma_store),
      .vpu_dma_store_ready_i  (vpu_dma_store_ready),
      .vpu_cmd_c_free_o       (vpu_cmd_c_free),
      .vpu_cmd_c_free_buffer_o(vpu_cmd_c_free_buffer),
      .vpu_cmd_p_free_o       (vpu_cmd_p_free),
      .vpu_cmd_p_free_buffer_o(vpu_cmd_p_free_buffer),
      .vpu_agen_ofs_wr_valid_o(vpu_agen_ofs_wr_valid),
      .vpu_agen_ofs_wr_o      (vpu_agen_ofs_wr),
      .vpu_cmd_o_ready_o      (vpu_cmd_o_ready)
  );

endmodule
