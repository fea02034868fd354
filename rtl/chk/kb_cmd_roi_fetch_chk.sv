module kb_cmd_roi_fetch_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    cmd_all_clear_i,
    input logic                                    walk_roi_start_i,
    input logic        [ RoiIdxW-1:0]              walk_roi_start_index_i,
    input kb_layer_t                               walk_roi_layer_i,
    input logic                                    roi_fetch_read_valid_o,
    input logic        [AxiAddrW-1:0]              roi_fetch_read_addr_o,
    input logic                                    roi_fetch_read_slot_o,
    input logic                                    fetch_roi_read_ready_i,
    input logic                                    fetch_roi_beat_valid_i,
    input logic                                    fetch_roi_beat_slot_i,
    input logic                                    roi_walk_valid_o,
    input kb_roi_rec_t                             roi_walk_rec_o,
    input logic                                    walk_roi_ready_i,
    input logic                                    raise,
    input logic                                    next_slot_q,
    input logic        [         1:0]              pending_q,
    input logic        [         1:0]              held_q,
    input logic        [         1:0]              stale_q,
    input logic                                    head_q,
    input logic        [         1:0][RoiIdxW-1:0] slot_index_q,
    input logic        [ RoiIdxW-1:0]              index_q
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [ AxiAddrW-1:0] table_base_q;
  logic [  RoiIdxW-1:0] last_q;
  logic [  RoiIdxW-1:0] start_index_q;
  logic [     DimW-1:0] bins_q;
  logic [RoiCountW-1:0] raised_q;
  logic [RoiCountW-1:0] popped_q;
  logic                 error_popped_q;
  int                   in_flight;

  // the layer as the walker started it, and the records raised and popped since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_q       <= '0;
      popped_q       <= '0;
      error_popped_q <= 1'b0;
    end else if (cmd_all_clear_i || walk_roi_start_i) begin
      raised_q       <= '0;
      popped_q       <= '0;
      error_popped_q <= 1'b0;
    end else begin
      if (raise) begin
        raised_q <= raised_q + 1'b1;
      end
      if (roi_walk_valid_o && walk_roi_ready_i) begin
        popped_q <= popped_q + 1'b1;
        error_popped_q <= error_popped_q || roi_walk_rec_o.error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_roi_start_i) begin
      table_base_q  <= walk_roi_layer_i.ofs_base;
      start_index_q <= walk_roi_start_index_i;
      last_q        <= walk_roi_layer_i.rois_last;
      bins_q        <= walk_roi_layer_i.out_w;
    end
  end

  assign in_flight = $countones(pending_q & ~stale_q) + $countones(held_q);

  // handshakes hold until taken
  a_read_held :
  assert property (roi_fetch_read_valid_o && !fetch_roi_read_ready_i && !cmd_all_clear_i
      |=> roi_fetch_read_valid_o && $stable(
      roi_fetch_read_addr_o
  ) && $stable(
      roi_fetch_read_slot_o
  ));

  a_record_held :
  assert property (roi_walk_valid_o && !walk_roi_ready_i && !cmd_all_clear_i
      && !walk_roi_start_i |=> roi_walk_valid_o && $stable(
      roi_walk_rec_o
  ));

  // A layer started at ROI r reads records from r on, at most two ahead of the walker, none past
  // R - 1, each at its own address. The first read after a start is ROI r's.
  a_two_in_flight :
  assert property (in_flight <= 2);

  a_within_table :
  assert property (raise |-> (int'(index_q) == int'(start_index_q) + int'(raised_q))
      && (int'(index_q) <= int'(last_q)));

  a_first_read_resumed :
  assert property (raise && (raised_q == '0) |-> index_q == start_index_q);

  a_read_address :
  assert property (raise |=> roi_fetch_read_valid_o && (roi_fetch_read_addr_o
      == table_base_q + AxiAddrW'(RoiRecordBytes) * (AxiAddrW'(start_index_q) + AxiAddrW'($past(
      raised_q
  )))));

  a_slot_free_on_raise :
  assert property (raise |-> !pending_q[next_slot_q] && !held_q[next_slot_q]);

  // beats only for a slot whose read is out
  a_beat_expected :
  assert property (fetch_roi_beat_valid_i && !cmd_all_clear_i |-> pending_q[fetch_roi_beat_slot_i]);

  // records reach the walker in ROI order, and nothing after a failing one
  a_in_order :
  assert property (roi_walk_valid_o |->
      int'(slot_index_q[head_q]) == int'(start_index_q) + int'(popped_q));

  a_none_after_error :
  assert property (error_popped_q |-> !roi_walk_valid_o);

  a_error_is_defined :
  assert property (roi_walk_valid_o |-> !$isunknown(roi_walk_rec_o.error));

  a_checked_fields :
  assert property (roi_walk_valid_o && !roi_walk_rec_o.error |->
      (int'(roi_walk_rec_o.half_width) == (int'(roi_walk_rec_o.window_w) + 1) / 2)
      && (int'(roi_walk_rec_o.plane)
      == ((int'(roi_walk_rec_o.window_h) + 1) / 2) * int'(roi_walk_rec_o.half_width))
      && (roi_walk_rec_o.plane <= PlaneW'(1024))
      && (roi_walk_rec_o.empty == ((roi_walk_rec_o.window_w == '0) || (roi_walk_rec_o.window_h == '0)))
      && (int'(roi_walk_rec_o.width_bins) <= int'(bins_q)));

  c_two_records_in_flight :
  cover property ((pending_q & ~stale_q) == 2'b11);

  c_two_held :
  cover property (held_q == 2'b11);

  c_start_later :
  cover property (raise && (raised_q == '0) && (start_index_q != '0));

  c_error_record :
  cover property (roi_walk_valid_o && roi_walk_rec_o.error);

endmodule
