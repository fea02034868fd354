module kb_acc_hazard_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_all_clear_i,
    input kb_step_tag_t head_tag_i,
    input logic         head_clear_o,
    input logic         head_issue_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic              valid;
    logic              c_buffer;
    logic              map_low;
    logic [PixelW-1:0] pixel;
  } issued_t;

  issued_t              issued_d0;
  issued_t              issued_q1;
  issued_t              issued_q2;
  logic                 head_reads;
  logic                 head_bank;
  logic    [PixelW-1:0] previous_pixel;
  logic    [PixelW-1:0] second_pixel;
  logic    [QueryPointW-1:0] popped_points_q;

  function automatic logic bank_of(logic [1:0] pixel_low, logic map_low);
    return map_low ? pixel_low[0] : pixel_low[1];
  endfunction

  assign head_reads = !head_tag_i.first_pass && !head_tag_i.stage_low;
  assign head_bank = bank_of(head_tag_i.pixel[1:0], head_tag_i.acc_map_low);
  assign previous_pixel = head_tag_i.pixel - PixelW'(1);
  assign second_pixel = head_tag_i.pixel - PixelW'(2);

  assign issued_d0 = '{
          valid: head_issue_i && !head_tag_i.stage_low
          && !(head_tag_i.attn && !head_tag_i.point_last),
          c_buffer: head_tag_i.c_buffer,
          map_low: head_tag_i.acc_map_low,
          pixel: head_tag_i.pixel
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_points_q <= '0;
    end else if (cmd_all_clear_i) begin
      popped_points_q <= '0;
    end else if (head_issue_i && head_tag_i.attn) begin
      popped_points_q <= head_tag_i.point_last ? '0 : popped_points_q + 1'b1;
    end
  end

  // accumulating steps issued one and two cycles earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q1 <= '0;
      issued_q2 <= '0;
    end else if (cmd_all_clear_i) begin
      issued_q1 <= '0;
      issued_q2 <= '0;
    end else begin
      issued_q1 <= issued_d0;
      issued_q2 <= issued_q1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_controls_known :
  assert property (!$isunknown({cmd_all_clear_i, head_issue_i}));

  a_issued_tag_known :
  assert property (head_issue_i |-> !$isunknown(head_tag_i) && head_clear_o);

  // the write of the step two cycles ahead meets no read on its bank
  a_bank_rule :
  assert property (head_issue_i && head_reads && issued_q2.valid
      && (issued_q2.c_buffer == head_tag_i.c_buffer)
      |-> bank_of(
      issued_q2.pixel[1:0], issued_q2.map_low
  ) != head_bank);

  // no read of a sum whose write is in flight
  a_pixel_rule :
  assert property (head_issue_i && head_reads |-> !(issued_q1.valid
      && (issued_q1.c_buffer == head_tag_i.c_buffer) && (issued_q1.pixel == head_tag_i.pixel))
      && !(issued_q2.valid && (issued_q2.c_buffer == head_tag_i.c_buffer)
      && (issued_q2.pixel == head_tag_i.pixel)));

  // a head waits at most two cycles
  a_progress :
  assert property (!issued_q1.valid && !issued_q2.valid |-> head_clear_o);

  // consecutive pixels run at one step per cycle
  a_run_flows :
  assert property (!head_tag_i.acc_map_low && issued_q1.valid && !issued_q1.map_low
      && (issued_q1.c_buffer == head_tag_i.c_buffer) && (issued_q1.pixel == previous_pixel)
      && (!issued_q2.valid || (issued_q2.c_buffer != head_tag_i.c_buffer)
      || (issued_q2.pixel == second_pixel)) |-> head_clear_o);

  // a pass of a multiple of four pixels wraps without a bubble
  a_wrap_flows :
  assert property (!head_tag_i.acc_map_low && issued_q1.valid && issued_q2.valid
      && (issued_q1.c_buffer == head_tag_i.c_buffer) && (issued_q2.c_buffer == head_tag_i.c_buffer)
      && (((head_tag_i.pixel == 0) && (issued_q1.pixel[1:0] == 2'd3)
      && (issued_q2.pixel == issued_q1.pixel - PixelW'(1))) || ((head_tag_i.pixel == 1)
      && (issued_q1.pixel == 0) && (issued_q2.pixel[1:0] == 2'd3))) |-> head_clear_o);

  // deformable INT4 steps two cycles apart
  a_map_low_flows :
  assert property (head_tag_i.acc_map_low && !issued_q1.valid && issued_q2.valid
      && issued_q2.map_low && (issued_q2.c_buffer == head_tag_i.c_buffer)
      && (issued_q2.pixel == previous_pixel) |-> head_clear_o);

  // An attention query makes one step of the array, a first write, which never waits.
  a_attn_first_write :
  assert property (head_issue_i && head_tag_i.attn |-> head_tag_i.first_pass
      && !head_tag_i.stage_low);

  a_attn_never_waits :
  assert property (head_tag_i.attn && head_tag_i.first_pass |-> head_clear_o);

  // Every point of a query or bin leaves the queue, and the last one, the only step that
  // reaches the accumulator, closes it after exactly the step's point count.
  a_query_points_popped :
  assert property (head_issue_i && head_tag_i.attn
      |-> (popped_points_q <= head_tag_i.query_last_point)
      && (head_tag_i.point_last == (popped_points_q == head_tag_i.query_last_point)));

  c_roi_bin_back_to_back :
  cover property (head_issue_i && head_tag_i.roi && head_tag_i.point_last && issued_q1.valid);

  c_attn_back_to_back :
  cover property (head_issue_i && head_tag_i.attn && head_tag_i.point_last && issued_q1.valid);

  c_attn_two_apart :
  cover property (head_issue_i && head_tag_i.attn && head_tag_i.point_last && !issued_q1.valid
      && issued_q2.valid);

  c_bank_wait :
  cover property (head_reads && !head_clear_o && !(issued_q1.valid
      && (issued_q1.pixel == head_tag_i.pixel)));

  c_pixel_wait :
  cover property (head_reads && !head_clear_o && issued_q1.valid
      && (issued_q1.pixel == head_tag_i.pixel));

  c_wrap_without_bubble :
  cover property (head_issue_i && head_reads && (head_tag_i.pixel == 0) && issued_q1.valid
      && (issued_q1.c_buffer == head_tag_i.c_buffer));

  // A pixel-rule wait against the step one cycle earlier, taken when the waiting head issues two
  // cycles later. Pass starts are at least 16 cycles apart, so only the unit testbench reaches it.
  logic pixel_near;

  assign pixel_near = head_reads && issued_q1.valid && (issued_q1.c_buffer == head_tag_i.c_buffer)
      && (issued_q1.pixel == head_tag_i.pixel);

  c_pixel_wait_one_back :
  cover property (head_issue_i && $past(pixel_near && !head_clear_o, 2)
      && ($past(head_tag_i, 2) == head_tag_i) && !$past(cmd_all_clear_i) && !$past(cmd_all_clear_i, 2));

endmodule
