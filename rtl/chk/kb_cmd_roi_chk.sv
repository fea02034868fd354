module kb_cmd_roi_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cmd_all_clear_i,
    input logic                          walk_roi_start_i,
    input kb_resume_t                    walk_roi_resume_i,
    input kb_layer_t                     walk_roi_layer_i,
    input logic        [LoadClasses-1:0] sched_roi_load_ready_i,
    input logic                          record_roi_valid_i,
    input kb_roi_rec_t                   record_roi_i,
    input logic                          roi_record_ready_o,
    input logic        [LoadClasses-1:0] roi_sched_load_valid_o,
    input kb_load_t                      roi_sched_load_o,
    input logic                          roi_sched_compute_valid_o,
    input kb_compute_t                   roi_sched_compute_o,
    input logic                          sched_roi_compute_ready_i,
    input logic                          roi_sched_error_o,
    input logic        [    RoiIdxW-1:0] roi_sched_error_index_o,
    input logic                          roi_sched_store_valid_o,
    input logic                          sched_roi_store_ready_i,
    input logic                          roi_walk_cut_o,
    input kb_resume_t                    roi_walk_resume_o,
    input logic                          roi_walk_busy_o,
    input logic        [    RoiIdxW-1:0] roi_q,
    input logic        [            3:0] group_q,
    input logic                          cur_empty_q,
    input logic                          cur_whole_q,
    input logic                          group_last,
    input logic                          tile_last
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || cmd_all_clear_i);

  logic window_taken;
  logic tile_taken;

  assign window_taken = roi_sched_load_valid_o[LoadAct] && sched_roi_load_ready_i[LoadAct];
  assign tile_taken = roi_sched_compute_valid_o && sched_roi_compute_ready_i
      && !roi_sched_compute_o.roi_entry;

  // the walk stays within the layer's ROIs and groups
  a_roi_in_layer :
  assert property (roi_walk_busy_o |-> (roi_q <= walk_roi_layer_i.rois_last)
      && (group_q <= walk_roi_layer_i.roi_groups_last));

  // A record is taken only with the ROI entry that carries it, and a failed one never.
  a_record_with_entry :
  assert property (roi_record_ready_o |-> record_roi_valid_i && !record_roi_i.error
      && roi_sched_compute_valid_o && roi_sched_compute_o.roi_entry);

  a_error_mark :
  assert property (roi_sched_error_o |-> record_roi_valid_i && record_roi_i.error
      && (roi_sched_error_index_o == roi_q));

  // the walk of a failed record issues nothing more until the clear
  logic marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
    end else if (cmd_all_clear_i || walk_roi_start_i) begin
      marked_q <= 1'b0;
    end else if (roi_sched_error_o) begin
      marked_q <= 1'b1;
    end
  end

  a_nothing_after_mark :
  assert property (marked_q |-> !(|roi_sched_load_valid_o) && !roi_sched_compute_valid_o
      && !roi_record_ready_o && !roi_sched_error_o && roi_walk_busy_o);

  // A window LOAD brings all groups only for a window that fits one buffer with all of them.
  a_window_groups :
  assert property (window_taken |-> (roi_sched_load_o.box.count2 == 16'd1)
      || (roi_sched_load_o.box.count2 == 16'(walk_roi_layer_i.roi_groups_last) + 16'd1));

  a_empty_unused :
  assert property (tile_taken |-> roi_sched_compute_o.a_unused == cur_empty_q);

  a_whole_base :
  assert property (tile_taken && !cur_whole_q |-> (roi_sched_compute_o.plane == '0)
      && (roi_sched_compute_o.slice_first_group == roi_sched_compute_o.first_group));

  // An ROI is done once the last tile of its last group is stored. A cut follows a done ROI
  // of this start, and the first ROI after a start is the saved one.
  logic               roi_done_q;
  logic               first_roi_q;
  logic [RoiIdxW-1:0] start_roi_q;
  logic [RoiIdxW-1:0] cut_roi;
  logic               store_taken;

  assign store_taken = roi_sched_store_valid_o && sched_roi_store_ready_i;
  assign cut_roi = roi_walk_resume_o[RoiIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roi_done_q  <= 1'b0;
      first_roi_q <= 1'b0;
    end else if (cmd_all_clear_i || walk_roi_start_i) begin
      roi_done_q  <= 1'b0;
      first_roi_q <= walk_roi_start_i;
    end else begin
      if (roi_record_ready_o) begin
        roi_done_q <= 1'b0;
      end else if (store_taken && group_last && tile_last) begin
        roi_done_q <= 1'b1;
      end
      if (roi_record_ready_o || roi_sched_error_o) begin
        first_roi_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      start_roi_q <= walk_roi_resume_i[RoiIdxW-1:0];
    end
  end

  a_cut_between_rois :
  assert property (roi_walk_cut_o |-> roi_done_q && (roi_q != walk_roi_layer_i.rois_last)
      && (cut_roi == roi_q + 1'b1));

  a_cut_ends_walk :
  assert property (roi_walk_cut_o |=> !roi_walk_busy_o);

  a_resume_first_roi :
  assert property ((roi_record_ready_o || roi_sched_error_o) && first_roi_q
      |-> roi_q == start_roi_q);

  a_resume_reserved_zero :
  assert property (walk_roi_start_i |-> walk_roi_resume_i[ResumeW-1:RoiIdxW] == '0);

  c_cut_between_rois :
  cover property (roi_walk_cut_o);

  c_resume_roi :
  cover property (roi_record_ready_o && first_roi_q && (start_roi_q != '0));

  c_resume_record_error :
  cover property (roi_sched_error_o && first_roi_q && (start_roi_q != '0));

  c_load_all_groups :
  cover property (window_taken && (roi_sched_load_o.box.count2 != 16'd1));

  c_load_group :
  cover property (window_taken && (roi_sched_load_o.box.count2 == 16'd1)
      && (walk_roi_layer_i.roi_groups_last != '0));

  c_empty_window :
  cover property (tile_taken && roi_sched_compute_o.a_unused);

  c_record_error_first :
  cover property (roi_sched_error_o && (roi_q == '0));

  c_record_error_later :
  cover property (roi_sched_error_o && (roi_q != '0));

  c_last_tile_short :
  cover property (tile_taken && roi_sched_compute_o.roi_restart == 1'b0
      && (roi_sched_compute_o.tile_h < walk_roi_layer_i.tile_h));

endmodule
