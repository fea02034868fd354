module kb_gather_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 cmd_all_clear_i,
    input logic                 agen_gather_sample_valid_i,
    input kb_sample_t           agen_gather_sample_i,
    input logic                 agen_gather_sample_ready_o,
    input logic                 gather_spad_rd_valid_o,
    input kb_act_lane_t   [3:0] gather_spad_rd_lane_o,
    input logic                 gather_interp_frac_valid_o,
    input kb_blend_frac_t       gather_interp_frac_o,
    input logic                 gather_interp_valid_o,
    input kb_blend_in_t         gather_interp_o,
    input logic                 seq_gather_wgt_ready_i,
    input logic                 gather_seq_pass_pop_o,
    input logic                 gather_cmd_a_free_o,
    input logic                 gather_cmd_a_free_buffer_o,
    input kb_stall_t            gather_host_stall_o,
    input logic                 pop,
    input kb_sample_t           head,
    input logic                 head_valid,
    input logic                 miss_head_ready,
    input logic                 hazard_ok
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Lanes = 4;

  logic sample_stall;
  logic prev_pop_q;
  logic prev_pop_miss_q;
  logic data_pop_q;

  assign sample_stall = agen_gather_sample_valid_i && !agen_gather_sample_ready_o
      && !cmd_all_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_pop_q <= 1'b0;
      prev_pop_miss_q <= 1'b0;
      data_pop_q <= 1'b0;
    end else begin
      prev_pop_q <= pop && !cmd_all_clear_i;
      prev_pop_miss_q <= pop && !head.hit;
      data_pop_q <= prev_pop_q && !cmd_all_clear_i;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // sample queue input
  a_sample_held :
  assert property (sample_stall |=> agen_gather_sample_valid_i && $stable(agen_gather_sample_i));

  // pop rules
  a_pop_needs_hazard_clear :
  assert property (pop |-> hazard_ok);

  a_pop_needs_lines :
  assert property (pop && !head.hit |-> miss_head_ready);

  a_pass_pop_with_weights :
  assert property (gather_seq_pass_pop_o |-> seq_gather_wgt_ready_i);

  a_pass_pop_is_pass_start :
  assert property (gather_seq_pass_pop_o == (pop && head.tag.pass_start));

  a_pop_without_cause :
  assert property (head_valid && !pop && !cmd_all_clear_i
                   |-> (head.tag.pass_start && !seq_gather_wgt_ready_i) || !hazard_ok
                   || !miss_head_ready);

  // stall causes, one per cycle without a pop, in the counters' order
  a_stall_onehot :
  assert property (pop ? (gather_host_stall_o == '0) : $onehot(gather_host_stall_o));

  a_stall_empty :
  assert property (gather_host_stall_o.empty == (!pop && (!head_valid || cmd_all_clear_i)));

  a_stall_miss :
  assert property (gather_host_stall_o.miss
                   == (head_valid && !cmd_all_clear_i && !miss_head_ready));

  a_stall_weight :
  assert property (gather_host_stall_o.weight
                   == (head_valid && !cmd_all_clear_i && miss_head_ready && head.tag.pass_start
                       && !seq_gather_wgt_ready_i));

  // replay steps skip every read
  a_replay_reads_nothing :
  assert property (pop && head.tag.replay |-> !gather_spad_rd_valid_o && head.hit);

  // read stage
  a_read_follows_pop :
  assert property (gather_interp_valid_o == data_pop_q);

  a_read_lanes :
  assert property (gather_spad_rd_valid_o |-> pop && head.hit && !head.pad);

  a_no_read_for_pad_or_miss :
  assert property (pop && (head.pad || !head.hit) |-> !gather_spad_rd_valid_o);

  // a read names a buffer only when it reads a corner of it
  a_read_has_corners :
  assert property (gather_spad_rd_valid_o |-> head.corner_valid != '0);

  a_fixed_latency :
  assert property (gather_interp_valid_o |-> gather_interp_o.tag == $past(head.tag, 2));

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_lane_only_with_read :
    assert property (gather_spad_rd_lane_o[l].en |-> gather_spad_rd_valid_o);

    for (genvar m = l + 1; m < Lanes; m++) begin : g_other
      a_lanes_distinct :
      assert property (gather_spad_rd_lane_o[l].en && gather_spad_rd_lane_o[m].en
                       |-> gather_spad_rd_lane_o[l].bank != gather_spad_rd_lane_o[m].bank);
    end
  end

  a_interp_known :
  assert property (gather_interp_valid_o |-> !$isunknown(
      {gather_interp_o.tag, gather_interp_o.pad, gather_interp_o.int4, gather_interp_o.integer_pos}
  ));

  for (genvar c = 0; c < Lanes; c++) begin : g_corner
    a_corner_known :
    assert property (gather_interp_valid_o && !gather_interp_o.pad && gather_interp_o.corner_valid[c]
                     |-> !$isunknown(
        gather_interp_o.corner[c]
    ));
  end

  // A release
  a_a_free :
  assert property (gather_cmd_a_free_o == (prev_pop_q && $past(head.tag.a_done)));

  a_a_free_buffer :
  assert property (gather_cmd_a_free_o |-> prev_pop_q && gather_cmd_a_free_buffer_o == $past(
      head.tag.a_buffer
  ));

  c_hazard_wait :
  cover property (gather_host_stall_o.hazard);

  c_miss_wait :
  cover property (gather_host_stall_o.miss);

  c_miss_then_hit :
  cover property (prev_pop_miss_q && pop && head.hit);

  c_weight_wait :
  cover property (head_valid && head.tag.pass_start && !seq_gather_wgt_ready_i);

  c_queue_full :
  cover property (agen_gather_sample_valid_i && !agen_gather_sample_ready_o);

  // fractions in the cycle after the pop, a cycle ahead of the corner words
  a_fractions_after_pop :
  assert property (gather_interp_frac_valid_o == prev_pop_q);

  a_fractions_of_head :
  assert property (gather_interp_frac_valid_o |-> gather_interp_frac_o.frac_y == $past(
      head.frac_y
  ) && gather_interp_frac_o.frac_x == $past(
      head.frac_x
  ));

  // test plan bins
  c_stall_empty :
  cover property (gather_host_stall_o.empty);

  c_stall_weight :
  cover property (gather_host_stall_o.weight);

endmodule
