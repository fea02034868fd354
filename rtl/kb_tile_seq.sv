module kb_tile_seq
  import kb_pkg::*;
  import kb_gather_pkg::*;
#(
    parameter int unsigned PopToCopy = 3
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
    input  logic                           seq_agen_step_ready_i,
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

  logic walk_cmd_ready;
  logic feed_cmd_ready;
  logic compute_accept;
  logic compute_depthwise;
  logic compute_pair;

  // The walker and the feeder take each compute in the same cycle.
  assign cmd_seq_compute_ready_o = walk_cmd_ready && feed_cmd_ready;
  assign compute_accept = cmd_seq_compute_valid_i && cmd_seq_compute_ready_o;
  assign compute_depthwise = (cmd_seq_compute_i.op == OpDwConv);
  assign compute_pair = (cmd_seq_compute_i.op == OpDeform) && cmd_seq_compute_i.deform_phase
      && cmd_seq_compute_i.pair;

  kb_tile_seq_walk u_walk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cmd_all_clear_i      (cmd_all_clear_i),
      .cmd_walk_valid_i     (compute_accept),
      .cmd_walk_i           (cmd_seq_compute_i),
      .walk_cmd_ready_o     (walk_cmd_ready),
      .seq_agen_step_valid_o(seq_agen_step_valid_o),
      .seq_agen_step_o      (seq_agen_step_o),
      .seq_agen_deform_o    (seq_agen_deform_o),
      .seq_agen_step_ready_i(seq_agen_step_ready_i)
  );

  kb_tile_seq_feed #(
      .PopToCopy(PopToCopy)
  ) u_feed (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_all_clear_i        (cmd_all_clear_i),
      .cmd_feed_valid_i       (compute_accept),
      .cmd_feed_w_buffer_i    (cmd_seq_compute_i.w_buffer),
      .cmd_feed_blocks_i      (cmd_seq_compute_i.blocks),
      .cmd_feed_depthwise_i   (compute_depthwise),
      .cmd_feed_group_odd_i   (cmd_seq_compute_i.group_odd),
      .cmd_feed_pair_i        (compute_pair),
      .cmd_feed_kernel_h_i    (cmd_seq_compute_i.kernel_h),
      .cmd_feed_kernel_w_i    (cmd_seq_compute_i.kernel_w),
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
