module fv_acc_hazard
  import kb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_all_clear_i,
    input kb_step_tag_t head_tag_i,
    input logic         head_issue_i
);

  typedef struct packed {
    logic              valid;
    logic              c_buffer;
    logic              map_low;
    logic [PixelW-1:0] pixel;
  } issued_t;

  logic                 head_clear;
  logic                 init_q = 1'b1;
  issued_t              issued_d0;
  issued_t              issued_q1;
  issued_t              issued_q2;
  logic                 head_reads;
  logic                 head_bank;
  logic                 write_bank;
  logic    [PixelW-1:0] previous_pixel;
  logic    [PixelW-1:0] second_pixel;

  kb_acc_hazard u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_all_clear_i(cmd_all_clear_i),
      .head_tag_i     (head_tag_i),
      .head_clear_o   (head_clear),
      .head_issue_i   (head_issue_i)
  );

  function automatic logic bank_of(logic [1:0] pixel_low, logic map_low);
    return map_low ? pixel_low[0] : pixel_low[1];
  endfunction

  // reset in the first cycle, and a head issues only when it is clear
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // A buffer keeps the bank map of its first write, so the head and the steps in flight on
  // its buffer agree.
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (!head_issue_i || head_clear);
      assume (!head_tag_i.attn || (head_tag_i.first_pass && !head_tag_i.stage_low));
      assume (!(issued_q1.valid && (issued_q1.c_buffer == head_tag_i.c_buffer))
          || (issued_q1.map_low == head_tag_i.acc_map_low));
      assume (!(issued_q2.valid && (issued_q2.c_buffer == head_tag_i.c_buffer))
          || (issued_q2.map_low == head_tag_i.acc_map_low));
    end
  end

  // accumulating steps issued one and two cycles earlier
  assign head_reads = !head_tag_i.first_pass && !head_tag_i.stage_low;
  assign head_bank = bank_of(head_tag_i.pixel[1:0], head_tag_i.acc_map_low);
  assign write_bank = bank_of(issued_q2.pixel[1:0], issued_q2.map_low);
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

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_bank_rule :
      assert (!(head_issue_i && head_reads && issued_q2.valid
          && (issued_q2.c_buffer == head_tag_i.c_buffer)) || (write_bank != head_bank));

      a_pixel_rule :
      assert (!(head_issue_i && head_reads) || !((issued_q1.valid
          && (issued_q1.c_buffer == head_tag_i.c_buffer) && (issued_q1.pixel == head_tag_i.pixel))
          || (issued_q2.valid && (issued_q2.c_buffer == head_tag_i.c_buffer)
          && (issued_q2.pixel == head_tag_i.pixel))));

      a_progress : assert (issued_q1.valid || issued_q2.valid || head_clear);

      a_run_flows :
      assert (!(!head_tag_i.acc_map_low && issued_q1.valid && !issued_q1.map_low
          && (issued_q1.c_buffer == head_tag_i.c_buffer) && (issued_q1.pixel == previous_pixel)
          && (!issued_q2.valid || (issued_q2.c_buffer != head_tag_i.c_buffer)
          || (issued_q2.pixel == second_pixel))) || head_clear);

      a_wrap_flows :
      assert (!(!head_tag_i.acc_map_low && issued_q1.valid && issued_q2.valid
          && (issued_q1.c_buffer == head_tag_i.c_buffer)
          && (issued_q2.c_buffer == head_tag_i.c_buffer)
          && (((head_tag_i.pixel == 0) && (issued_q1.pixel[1:0] == 2'd3)
          && (issued_q2.pixel == issued_q1.pixel - PixelW'(1))) || ((head_tag_i.pixel == 1)
          && (issued_q1.pixel == 0) && (issued_q2.pixel[1:0] == 2'd3)))) || head_clear);

      a_attn_never_waits : assert (!head_tag_i.attn || head_clear);

      a_map_low_flows :
      assert (!(head_tag_i.acc_map_low && !issued_q1.valid && issued_q2.valid
          && issued_q2.map_low && (issued_q2.c_buffer == head_tag_i.c_buffer)
          && (issued_q2.pixel == previous_pixel)) || head_clear);
    end
  end

  // the unit's own copy of the last two steps
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      a_copy_q1 :
      assert (u_dut.issued_valid_q1 == issued_q1.valid && (!issued_q1.valid
          || (u_dut.issued_q1.c_buffer == issued_q1.c_buffer
          && u_dut.issued_q1.pixel == issued_q1.pixel
          && u_dut.issued_q1.bank == bank_of(
          issued_q1.pixel[1:0], issued_q1.map_low
      ))));

      a_copy_q2 :
      assert (u_dut.issued_valid_q2 == issued_q2.valid && (!issued_q2.valid
          || (u_dut.issued_q2.c_buffer == issued_q2.c_buffer
          && u_dut.issued_q2.pixel == issued_q2.pixel
          && u_dut.issued_q2.bank == bank_of(
          issued_q2.pixel[1:0], issued_q2.map_low
      ))));
    end
  end

endmodule
