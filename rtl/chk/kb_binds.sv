bind kb_host_if kb_host_if_chk u_kb_host_if_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pwrite_i    (apb_pwrite_i),
    .apb_paddr_i     (apb_paddr_i),
    .apb_pwdata_i    (apb_pwdata_i),
    .apb_pstrb_i     (apb_pstrb_i),
    .apb_prdata_o    (apb_prdata_o),
    .apb_pready_o    (apb_pready_o),
    .apb_pslverr_o   (apb_pslverr_o),
    .host_cmd_pulse_o(host_cmd_pulse_o),
    .int_status_q    (int_status_q),
    .int_enable_q    (int_enable_q),
    .irq_o           (irq_o)
);

bind kb_cmd_proc kb_cmd_proc_chk u_kb_cmd_proc_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_dma_desc_valid_o   (cmd_dma_desc_valid_o),
    .cmd_dma_desc_addr_o    (cmd_dma_desc_addr_o),
    .cmd_dma_desc_ready_i   (cmd_dma_desc_ready_i),
    .cmd_dma_load_valid_o   (cmd_dma_load_valid_o),
    .cmd_dma_load_o         (cmd_dma_load_o),
    .cmd_dma_load_ready_i   (cmd_dma_load_ready_i),
    .cmd_dma_store_valid_o  (cmd_dma_store_valid_o),
    .cmd_dma_store_o        (cmd_dma_store_o),
    .cmd_dma_store_ready_i  (cmd_dma_store_ready_i),
    .cmd_seq_compute_valid_o(cmd_seq_compute_valid_o),
    .cmd_seq_compute_o      (cmd_seq_compute_o),
    .cmd_seq_compute_ready_i(cmd_seq_compute_ready_i),
    .cmd_vpu_post_valid_o   (cmd_vpu_post_valid_o),
    .cmd_vpu_post_o         (cmd_vpu_post_o),
    .cmd_vpu_post_ready_i   (cmd_vpu_post_ready_i),
    .cmd_all_abort_o        (cmd_all_abort_o),
    .cmd_all_clear_o        (cmd_all_clear_o)
);

bind kb_cmd_fetch kb_cmd_fetch_chk u_kb_cmd_fetch_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cmd_all_clear_i     (cmd_all_clear_i),
    .dma_cmd_desc_valid_i(dma_cmd_desc_valid_i),
    .dma_cmd_desc_last_i (dma_cmd_desc_last_i),
    .pending_q           (pending_q),
    .request_q           (request_q),
    .desc_valid_q        (desc_valid_q),
    .beat_q              (beat_q),
    .cmd_dma_desc_addr_o (cmd_dma_desc_addr_o)
);

bind kb_cmd_walker kb_cmd_walker_chk u_kb_cmd_walker_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .host_cmd_enable_i         (host_cmd_enable_i),
    .decode_walk_layer_i       (decode_walk_layer_i),
    .sched_walk_run_i          (sched_walk_run_i),
    .sched_walk_idle_i         (sched_walk_idle_i),
    .walk_sched_start_o        (walk_sched_start_o),
    .walk_sched_error_o        (walk_sched_error_o),
    .walk_sched_load_valid_o   (walk_sched_load_valid_o),
    .walk_sched_compute_valid_o(walk_sched_compute_valid_o),
    .walk_sched_compute_o      (walk_sched_compute_o),
    .walk_sched_post_valid_o   (walk_sched_post_valid_o),
    .walk_sched_store_valid_o  (walk_sched_store_valid_o)
);

bind kb_cmd_sched kb_cmd_sched_chk u_kb_cmd_sched_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .stop                 (stop),
    .clear                (clear),
    .a_state_q            (a_state_q),
    .w_state_q            (w_state_q),
    .p_state_q            (p_state_q),
    .c_state_q            (c_state_q),
    .load_fire            (load_fire),
    .load_head            (load_head),
    .compute_fire         (compute_fire),
    .compute_head         (compute_head),
    .post_fire            (post_fire),
    .post_head            (post_head),
    .unit_cmd_events_i    (unit_cmd_events_i),
    .load_expect_valid    (load_expect_valid),
    .a_expect_valid       (a_expect_valid),
    .a_expect_buffer      (a_expect_buffer),
    .w_expect_valid       (w_expect_valid),
    .w_expect_buffer      (w_expect_buffer),
    .c_ready_expect_valid (c_ready_expect_valid),
    .c_ready_expect_buffer(c_ready_expect_buffer),
    .c_free_expect_valid  (c_free_expect_valid),
    .c_free_expect_buffer (c_free_expect_buffer),
    .p_expect_valid       (p_expect_valid),
    .p_expect_buffer      (p_expect_buffer),
    .store_expect_valid   (store_expect_valid),
    .walk_sched_start_i   (walk_sched_start_i),
    .sched_walk_room_o    (sched_walk_room_o),
    .desc_complete        (desc_complete),
    .desc_valid           (desc_valid),
    .dma_cmd_idle_i       (dma_cmd_idle_i),
    .cmd_all_abort_o      (cmd_all_abort_o),
    .cmd_all_clear_o      (cmd_all_clear_o)
);

bind kb_tile_seq kb_tile_seq_chk #(
    .PopToCopy(PopToCopy)
) u_kb_tile_seq_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_all_clear_i        (cmd_all_clear_i),
    .cmd_seq_compute_valid_i(cmd_seq_compute_valid_i),
    .cmd_seq_compute_i      (cmd_seq_compute_i),
    .cmd_seq_compute_ready_o(cmd_seq_compute_ready_o),
    .seq_agen_step_valid_o  (seq_agen_step_valid_o),
    .seq_agen_step_o        (seq_agen_step_o),
    .seq_agen_step_ready_i  (seq_agen_step_ready_i),
    .seq_wspad_rd_valid_o   (seq_wspad_rd_valid_o),
    .seq_wspad_rd_buffer_o  (seq_wspad_rd_buffer_o),
    .seq_wspad_rd_addr_o    (seq_wspad_rd_addr_o),
    .wspad_seq_rd_data_i    (wspad_seq_rd_data_i),
    .seq_mac_shadow_we_o    (seq_mac_shadow_we_o),
    .seq_mac_shadow_row_o   (seq_mac_shadow_row_o),
    .seq_mac_shadow_data_o  (seq_mac_shadow_data_o),
    .mac_seq_swap_i         (mac_seq_swap_i),
    .seq_gather_wgt_ready_o (seq_gather_wgt_ready_o),
    .gather_seq_pass_pop_i  (gather_seq_pass_pop_i),
    .seq_cmd_w_free_o       (seq_cmd_w_free_o),
    .seq_cmd_w_free_buffer_o(seq_cmd_w_free_buffer_o)
);

bind kb_agen kb_agen_chk u_kb_agen_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .seq_agen_step_valid_i     (seq_agen_step_valid_i),
    .seq_agen_step_i           (seq_agen_step_i),
    .seq_agen_step_ready_o     (seq_agen_step_ready_o),
    .agen_gather_sample_valid_o(agen_gather_sample_valid_o),
    .agen_gather_sample_o      (agen_gather_sample_o),
    .agen_gather_sample_ready_i(agen_gather_sample_ready_i),
    .agen_cmd_o_free_o         (agen_cmd_o_free_o),
    .inside_y                  (inside_y),
    .inside_x                  (inside_x),
    .window_y                  (window_y),
    .window_x                  (window_x)
);

bind kb_gather kb_gather_chk u_kb_gather_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .cmd_all_clear_i           (cmd_all_clear_i),
    .agen_gather_sample_valid_i(agen_gather_sample_valid_i),
    .agen_gather_sample_i      (agen_gather_sample_i),
    .agen_gather_sample_ready_o(agen_gather_sample_ready_o),
    .gather_spad_rd_valid_o    (gather_spad_rd_valid_o),
    .gather_spad_rd_lane_o     (gather_spad_rd_lane_o),
    .gather_interp_valid_o     (gather_interp_valid_o),
    .gather_interp_o           (gather_interp_o),
    .seq_gather_wgt_ready_i    (seq_gather_wgt_ready_i),
    .gather_seq_pass_pop_o     (gather_seq_pass_pop_o),
    .gather_cmd_a_free_o       (gather_cmd_a_free_o),
    .gather_cmd_a_free_buffer_o(gather_cmd_a_free_buffer_o),
    .gather_dma_line_valid_o   (gather_dma_line_valid_o),
    .pop                       (pop),
    .head                      (head),
    .head_valid                (head_valid)
);

bind kb_act_spad kb_act_spad_chk u_kb_act_spad_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dma_spad_wr_valid_i    (dma_spad_wr_valid_i),
    .dma_spad_wr_i          (dma_spad_wr_i),
    .gather_spad_rd_valid_i (gather_spad_rd_valid_i),
    .gather_spad_rd_buffer_i(gather_spad_rd_buffer_i),
    .gather_spad_rd_lane_i  (gather_spad_rd_lane_i)
);

bind kb_wgt_spad kb_wgt_spad_chk u_kb_wgt_spad_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .dma_spad_wr_valid_i  (dma_spad_wr_valid_i),
    .dma_spad_wr_i        (dma_spad_wr_i),
    .seq_wspad_rd_valid_i (seq_wspad_rd_valid_i),
    .seq_wspad_rd_buffer_i(seq_wspad_rd_buffer_i),
    .seq_wspad_rd_addr_i  (seq_wspad_rd_addr_i)
);

bind kb_interp kb_interp_chk u_kb_interp_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cmd_all_clear_i      (cmd_all_clear_i),
    .gather_interp_valid_i(gather_interp_valid_i),
    .gather_interp_i      (gather_interp_i),
    .interp_mac_valid_o   (interp_mac_valid_o),
    .interp_mac_o         (interp_mac_o)
);

bind kb_mac_array kb_mac_array_chk u_kb_mac_array_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cmd_all_clear_i     (cmd_all_clear_i),
    .interp_mac_valid_i  (interp_mac_valid_i),
    .interp_mac_i        (interp_mac_i),
    .seq_mac_shadow_we_i (seq_mac_shadow_we_i),
    .seq_mac_shadow_row_i(seq_mac_shadow_row_i),
    .mac_seq_swap_o      (mac_seq_swap_o),
    .mac_acc_read_valid_o(mac_acc_read_valid_o),
    .mac_acc_read_o      (mac_acc_read_o),
    .mac_acc_csa_valid_o (mac_acc_csa_valid_o),
    .mac_acc_csa_o       (mac_acc_csa_o),
    .mac_host_fire_o     (mac_host_fire_o)
);

bind kb_accum kb_accum_chk u_kb_accum_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .cmd_all_clear_i         (cmd_all_clear_i),
    .mac_acc_read_valid_i    (mac_acc_read_valid_i),
    .mac_acc_read_i          (mac_acc_read_i),
    .mac_acc_csa_valid_i     (mac_acc_csa_valid_i),
    .mac_acc_csa_i           (mac_acc_csa_i),
    .vpu_acc_rd_valid_i      (vpu_acc_rd_valid_i),
    .vpu_acc_rd_buffer_i     (vpu_acc_rd_buffer_i),
    .vpu_acc_rd_pixel_i      (vpu_acc_rd_pixel_i),
    .acc_cmd_c_ready_o       (acc_cmd_c_ready_o),
    .acc_cmd_c_ready_buffer_o(acc_cmd_c_ready_buffer_o),
    .bank_req                (bank_req),
    .bank_we                 (bank_we)
);

bind kb_vpu kb_vpu_chk u_kb_vpu_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_all_clear_i        (cmd_all_clear_i),
    .cmd_vpu_post_valid_i   (cmd_vpu_post_valid_i),
    .cmd_vpu_post_i         (cmd_vpu_post_i),
    .cmd_vpu_post_ready_o   (cmd_vpu_post_ready_o),
    .dma_spad_wr_valid_i    (dma_spad_wr_valid_i),
    .dma_spad_wr_i          (dma_spad_wr_i),
    .vpu_acc_rd_valid_o     (vpu_acc_rd_valid_o),
    .vpu_acc_rd_buffer_o    (vpu_acc_rd_buffer_o),
    .vpu_acc_rd_pixel_o     (vpu_acc_rd_pixel_o),
    .vpu_dma_store_valid_o  (vpu_dma_store_valid_o),
    .vpu_dma_store_o        (vpu_dma_store_o),
    .vpu_dma_store_ready_i  (vpu_dma_store_ready_i),
    .vpu_cmd_c_free_o       (vpu_cmd_c_free_o),
    .vpu_cmd_c_free_buffer_o(vpu_cmd_c_free_buffer_o),
    .vpu_cmd_p_free_o       (vpu_cmd_p_free_o),
    .vpu_cmd_p_free_buffer_o(vpu_cmd_p_free_buffer_o),
    .vpu_cmd_o_ready_o      (vpu_cmd_o_ready_o),
    .busy_q                 (busy_q),
    .post_q                 (post_q),
    .store_push             (store_push),
    .store_ready            (store_ready)
);

bind kb_dma kb_dma_chk u_kb_dma_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cmd_all_clear_i        (cmd_all_clear_i),
    .cmd_all_abort_i        (cmd_all_abort_i),
    .axi_arvalid_o          (axi_arvalid_o),
    .axi_arready_i          (axi_arready_i),
    .axi_arid_o             (axi_arid_o),
    .axi_araddr_o           (axi_araddr_o),
    .axi_arlen_o            (axi_arlen_o),
    .axi_arsize_o           (axi_arsize_o),
    .axi_arburst_o          (axi_arburst_o),
    .axi_arcache_o          (axi_arcache_o),
    .axi_arprot_o           (axi_arprot_o),
    .axi_rvalid_i           (axi_rvalid_i),
    .axi_rready_o           (axi_rready_o),
    .axi_rid_i              (axi_rid_i),
    .axi_rlast_i            (axi_rlast_i),
    .axi_awvalid_o          (axi_awvalid_o),
    .axi_awready_i          (axi_awready_i),
    .axi_awid_o             (axi_awid_o),
    .axi_awaddr_o           (axi_awaddr_o),
    .axi_awlen_o            (axi_awlen_o),
    .axi_awsize_o           (axi_awsize_o),
    .axi_awburst_o          (axi_awburst_o),
    .axi_awcache_o          (axi_awcache_o),
    .axi_awprot_o           (axi_awprot_o),
    .axi_wvalid_o           (axi_wvalid_o),
    .axi_wready_i           (axi_wready_i),
    .axi_wdata_o            (axi_wdata_o),
    .axi_wstrb_o            (axi_wstrb_o),
    .axi_wlast_o            (axi_wlast_o),
    .axi_bvalid_i           (axi_bvalid_i),
    .axi_bready_o           (axi_bready_o),
    .dma_cmd_desc_valid_o   (dma_cmd_desc_valid_o),
    .dma_cmd_desc_last_o    (dma_cmd_desc_last_o),
    .gather_dma_line_valid_i(gather_dma_line_valid_i),
    .gather_dma_line_addr_i (gather_dma_line_addr_i),
    .dma_gather_line_valid_o(dma_gather_line_valid_o),
    .dma_spad_wr_valid_o    (dma_spad_wr_valid_o),
    .dma_spad_wr_o          (dma_spad_wr_o),
    .dma_cmd_error_o        (dma_cmd_error_o),
    .dma_cmd_idle_o         (dma_cmd_idle_o),
    .bulk_count             (bulk_count)
);
