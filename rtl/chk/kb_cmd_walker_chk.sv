module kb_cmd_walker_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            host_cmd_enable_i,
    input kb_layer_t                       decode_walk_layer_i,
    input logic                            sched_walk_run_i,
    input logic                            sched_walk_idle_i,
    input logic                            walk_sched_start_o,
    input logic                            walk_sched_error_o,
    input logic          [LoadClasses-1:0] walk_sched_load_valid_o,
    input logic                            walk_sched_compute_valid_o,
    input kb_compute_t                     walk_sched_compute_o,
    input logic                            walk_sched_post_valid_o,
    input kb_post_t                        walk_sched_post_o,
    input logic                            walk_sched_store_valid_o,
    input kb_cmd_store_t                   walk_sched_store_o,
    input kb_layer_t                       layer_q
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // a fenced layer, or a failed one, starts only after every earlier layer completed
  a_fence :
  assert property (walk_sched_start_o && decode_walk_layer_i.fence |-> sched_walk_idle_i);

  a_error_in_order :
  assert property (walk_sched_error_o |-> sched_walk_idle_i);

  a_start_enabled :
  assert property (walk_sched_start_o || walk_sched_error_o
      |-> host_cmd_enable_i && sched_walk_run_i);

  a_start_or_error :
  assert property (!(walk_sched_start_o && walk_sched_error_o));

  // one instruction at a time
  a_one_instruction :
  assert property ($onehot0(
      {
        walk_sched_load_valid_o,
        walk_sched_compute_valid_o,
        walk_sched_post_valid_o,
        walk_sched_store_valid_o
      }
  ));

  a_chunk_in_slice :
  assert property (walk_sched_compute_valid_o |-> walk_sched_compute_o.first_tap
      < (walk_sched_compute_o.kernel_h * walk_sched_compute_o.kernel_w));

  // a depthwise chunk is one or both groups of its slice, from tap 0
  a_depthwise_chunk :
  assert property (walk_sched_compute_valid_o && (walk_sched_compute_o.op == OpDwConv)
      |-> (walk_sched_compute_o.first_tap == '0) && !walk_sched_compute_o.int4
      && ((8'(walk_sched_compute_o.blocks)
      == 8'(walk_sched_compute_o.kernel_h) * 8'(walk_sched_compute_o.kernel_w))
      || ((8'(walk_sched_compute_o.blocks)
      == 8'd2 * 8'(walk_sched_compute_o.kernel_h) * 8'(walk_sched_compute_o.kernel_w))
      && (walk_sched_compute_o.first_group == '0)))
      && (walk_sched_compute_o.first_group <= walk_sched_compute_o.group_last));

  // a pair chunk holds at most half a weight bank of each group and names both C buffers
  a_pair_chunk :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.pair
      |-> walk_sched_compute_o.deform_phase
      && (walk_sched_compute_o.blocks <= 6'(PairChunkBlocksMax)));

  a_deform_phase_op :
  assert property (walk_sched_compute_valid_o && walk_sched_compute_o.deform_phase
      |-> walk_sched_compute_o.op == OpDeform);

  a_offset_post_roles :
  assert property (walk_sched_post_valid_o && (walk_sched_post_o.o_first
      || walk_sched_post_o.o_last) |-> walk_sched_post_o.offsets_mode
      && !walk_sched_post_o.offsets_store);

  a_offset_store_box :
  assert property (walk_sched_store_valid_o && layer_q.out_offsets
      |-> (walk_sched_store_o.store.box.group_dim == 2'd0)
      && (walk_sched_store_o.store.box.stride0 == 32'd16)
      && (walk_sched_store_o.store.box.count3 == 16'd1));

  c_fence_wait :
  cover property (decode_walk_layer_i.fence && !sched_walk_idle_i && sched_walk_run_i);

endmodule
