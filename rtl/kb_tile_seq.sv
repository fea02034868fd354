module kb_tile_seq
  import kb_pkg::*;
  import kb_gather_pkg::*;
#(
    parameter int unsigned PopToCopy = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_all_clear_i,
    input  logic                           cmd_seq_compute_valid_i,
    input  kb_compute_t                    cmd_seq_compute_i,
    output logic                           cmd_seq_compute_ready_o,
    output logic                           seq_agen_step_valid_o,
    output kb_step_t                       seq_agen_step_o,
    output kb_deform_step_t                seq_agen_deform_o,
    output kb_attn_step_t                  seq_agen_attn_o,
    input  logic                           seq_agen_step_ready_i,
    output logic                           seq_agen_ref_req_valid_o,
    output kb_ref_request_t                seq_agen_ref_req_o,
    input  logic                           seq_agen_ref_req_ready_i,
    input  logic                           agen_seq_ref_valid_i,
    input  kb_ref_point_t                  agen_seq_ref_i,
    output logic                           agen_seq_ref_ready_o,
    output logic                           seq_wspad_rd_valid_o,
    output logic                           seq_wspad_rd_buffer_o,
    output logic            [WgtAddrW-1:0] seq_wspad_rd_addr_o,
    input  logic            [WgtWordW-1:0] wspad_seq_rd_data_i,
    output logic                           seq_mac_shadow_we_o,
    output logic            [         3:0] seq_mac_shadow_row_o,
    output logic            [WgtWordW-1:0] seq_mac_shadow_data_o,
    input  logic                           mac_seq_swap_i,
    output logic                           seq_gather_wgt_ready_o,
    input  logic                           gather_seq_pass_pop_i,
    output logic                           seq_cmd_w_free_o,
    output logic                           seq_cmd_w_free_buffer_o
);

  logic                  walk_cmd_ready;
  logic                  walk_busy;
  logic                  walk_valid;
  logic                  walk_step_valid;
  kb_step_t              walk_step;
  kb_deform_step_t       walk_deform;
  logic                  attn_cmd_ready;
  logic                  attn_busy;
  logic                  attn_valid;
  logic                  attn_step_valid;
  kb_step_t              attn_step;
  kb_deform_step_t       attn_deform;
  kb_attn_step_t         attn_point;
  logic                  roi_cmd_ready;
  logic                  roi_busy;
  logic                  roi_valid;
  logic                  roi_step_valid;
  kb_step_t              roi_step;
  kb_deform_step_t       roi_deform;
  kb_attn_step_t         roi_point;
  logic                  roi_map_write;
  kb_level_t             roi_map_write_data;
  kb_level_t             roi_map;
  logic                  feed_cmd_ready;
  logic                  feed_valid;
  logic                  compute_attn;
  logic                  compute_roi;
  logic                  compute_entry;
  logic                  compute_codebook;
  kb_codebook_t          codebook_q;
  logic                  compute_unit;
  logic                  compute_depthwise;
  logic                  compute_pair;
  logic                  compute_group_odd;
  logic            [5:0] compute_blocks;

  // Attention and ROI computes and their entries go to their own walks, the others to the loop
  // walk. Steps of two walks never interleave, so a compute waits while another walk holds steps.
  // A codebook entry is taken at once, because every compute already in the feeder holds its own
  // copy of the codebook.
  assign compute_attn = (cmd_seq_compute_i.op == OpAttn);
  assign compute_roi = (cmd_seq_compute_i.op == OpRoi);
  assign compute_codebook = cmd_seq_compute_i.codebook_entry;
  assign compute_entry = cmd_seq_compute_i.level_entry || cmd_seq_compute_i.roi_entry
      || compute_codebook;
  assign compute_unit = (compute_attn || compute_roi) && !compute_entry;

  always_comb begin
    if (compute_codebook) begin
      cmd_seq_compute_ready_o = 1'b1;
    end else if (compute_roi) begin
      cmd_seq_compute_ready_o = roi_cmd_ready
          && (cmd_seq_compute_i.roi_entry || (feed_cmd_ready && !walk_busy && !attn_busy));
    end else if (cmd_seq_compute_i.level_entry) begin
      cmd_seq_compute_ready_o = attn_cmd_ready && !roi_busy;
    end else if (compute_attn) begin
      cmd_seq_compute_ready_o = attn_cmd_ready && feed_cmd_ready && !walk_busy && !roi_busy;
    end else begin
      cmd_seq_compute_ready_o = walk_cmd_ready && feed_cmd_ready && !attn_busy && !roi_busy;
    end
  end

  assign walk_valid = cmd_seq_compute_valid_i && !compute_attn && !compute_roi
      && !compute_codebook && cmd_seq_compute_ready_o;
  assign attn_valid = cmd_seq_compute_valid_i && compute_attn && cmd_seq_compute_ready_o;
  assign roi_valid = cmd_seq_compute_valid_i && compute_roi && cmd_seq_compute_ready_o;
  assign feed_valid = cmd_seq_compute_valid_i && !compute_entry && cmd_seq_compute_ready_o;

  // last codebook taken
  always_ff @(posedge clk_i) begin
    if (cmd_seq_compute_valid_i && compute_codebook) begin
      codebook_q <= kb_entry_codebook(cmd_seq_compute_i);
    end
  end

  assign compute_depthwise = (cmd_seq_compute_i.op == OpDwConv);
  assign compute_pair = (cmd_seq_compute_i.op == OpDeform) && cmd_seq_compute_i.deform_phase
      && cmd_seq_compute_i.pair;
  assign compute_group_odd = compute_unit ? cmd_seq_compute_i.first_group[0]
      : cmd_seq_compute_i.group_odd;
  assign compute_blocks = compute_unit ? 6'd1 : cmd_seq_compute_i.blocks;

  // one walk holds steps at a time
  assign seq_agen_step_valid_o = walk_step_valid || attn_step_valid || roi_step_valid;

  always_comb begin
    if (roi_busy) begin
      seq_agen_step_o   = roi_step;
      seq_agen_deform_o = roi_deform;
      seq_agen_attn_o   = roi_point;
    end else if (attn_busy) begin
      seq_agen_step_o   = attn_step;
      seq_agen_deform_o = attn_deform;
      seq_agen_attn_o   = attn_point;
    end else begin
      seq_agen_step_o   = walk_step;
      seq_agen_deform_o = walk_deform;
      seq_agen_attn_o   = '0;
    end
  end

  kb_tile_seq_walk u_walk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cmd_all_clear_i      (cmd_all_clear_i),
      .cmd_walk_valid_i     (walk_valid),
      .cmd_walk_i           (cmd_seq_compute_i),
      .walk_cmd_ready_o     (walk_cmd_ready),
      .walk_busy_o          (walk_busy),
      .seq_agen_step_valid_o(walk_step_valid),
      .seq_agen_step_o      (walk_step),
      .seq_agen_deform_o    (walk_deform),
      .seq_agen_step_ready_i(seq_agen_step_ready_i)
  );

  kb_tile_seq_attn u_attn (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cmd_all_clear_i         (cmd_all_clear_i),
      .cmd_attn_valid_i        (attn_valid),
      .cmd_attn_i              (cmd_seq_compute_i),
      .attn_cmd_ready_o        (attn_cmd_ready),
      .attn_busy_o             (attn_busy),
      .seq_agen_ref_req_valid_o(seq_agen_ref_req_valid_o),
      .seq_agen_ref_req_o      (seq_agen_ref_req_o),
      .seq_agen_ref_req_ready_i(seq_agen_ref_req_ready_i),
      .agen_seq_ref_valid_i    (agen_seq_ref_valid_i),
      .agen_seq_ref_i          (agen_seq_ref_i),
      .agen_seq_ref_ready_o    (agen_seq_ref_ready_o),
      .attn_step_valid_o       (attn_step_valid),
      .attn_step_o             (attn_step),
      .attn_deform_o           (attn_deform),
      .attn_point_o            (attn_point),
      .attn_step_ready_i       (seq_agen_step_ready_i),
      .roi_attn_map_write_i    (roi_map_write),
      .roi_attn_map_i          (roi_map_write_data),
      .attn_roi_map_o          (roi_map)
  );

  kb_tile_seq_roi u_roi (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_all_clear_i     (cmd_all_clear_i),
      .cmd_roi_valid_i     (roi_valid),
      .cmd_roi_i           (cmd_seq_compute_i),
      .roi_cmd_ready_o     (roi_cmd_ready),
      .roi_busy_o          (roi_busy),
      .roi_step_valid_o    (roi_step_valid),
      .roi_step_o          (roi_step),
      .roi_deform_o        (roi_deform),
      .roi_point_o         (roi_point),
      .roi_step_ready_i    (seq_agen_step_ready_i),
      .roi_attn_map_write_o(roi_map_write),
      .roi_attn_map_o      (roi_map_write_data),
      .attn_roi_map_i      (roi_map)
  );

  kb_tile_seq_feed #(
      .PopToCopy(PopToCopy)
  ) u_feed (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .cmd_feed_valid_i       (feed_valid),
      .cmd_feed_w_buffer_i    (cmd_seq_compute_i.w_buffer),
      .cmd_feed_blocks_i      (compute_blocks),
      .cmd_feed_depthwise_i   (compute_depthwise),
      .cmd_feed_unit_i        (compute_unit),
      .cmd_feed_group_odd_i   (compute_group_odd),
      .cmd_feed_dw_position_i (cmd_seq_compute_i.dw_position),
      .cmd_feed_pair_i        (compute_pair),
      .cmd_feed_kernel_h_i    (cmd_seq_compute_i.kernel_h),
      .cmd_feed_kernel_w_i    (cmd_seq_compute_i.kernel_w),
      .cmd_feed_codebook_i    (cmd_seq_compute_i.codebook),
      .cmd_feed_entries_i     (codebook_q),
      .feed_cmd_ready_o       (feed_cmd_ready),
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

endmodule
