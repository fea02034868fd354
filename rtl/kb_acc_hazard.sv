module kb_acc_hazard
  import kb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         cmd_all_clear_i,
    input  kb_step_tag_t head_tag_i,
    output logic         head_clear_o,
    input  logic         head_issue_i
);

  typedef struct packed {
    logic              c_buffer;
    logic              bank;
    logic [PixelW-1:0] pixel;
  } issued_t;

  logic    head_bank;
  logic    head_reads;
  logic    bank_busy;
  logic    pixel_busy;

  logic    issued_valid_d0;
  issued_t issued_d0;
  logic    issued_valid_q1;
  issued_t issued_q1;
  logic    issued_valid_q2;
  issued_t issued_q2;

  // verilator lint_off UNUSEDSIGNAL
  kb_step_tag_t unused_tag;
  assign unused_tag = head_tag_i;
  // verilator lint_on UNUSEDSIGNAL

  // bank of the head within its buffer
  assign head_bank = head_tag_i.acc_map_low ? head_tag_i.pixel[0] : head_tag_i.pixel[1];

  // First-pass steps write without reading, and every later reader is checked against them
  // when it reaches the head, so they need no check of their own.
  assign head_reads = !head_tag_i.first_pass && !head_tag_i.stage_low;

  // the step issued two cycles earlier writes when the head would read
  assign bank_busy = issued_valid_q2 && (issued_q2.c_buffer == head_tag_i.c_buffer)
      && (issued_q2.bank == head_bank);

  // the head would read a sum whose write is still in flight
  assign pixel_busy = (issued_valid_q1 && (issued_q1.c_buffer == head_tag_i.c_buffer)
      && (issued_q1.pixel == head_tag_i.pixel))
      || (issued_valid_q2 && (issued_q2.c_buffer == head_tag_i.c_buffer)
      && (issued_q2.pixel == head_tag_i.pixel));

  assign head_clear_o = !head_reads || !(bank_busy || pixel_busy);

  // Accumulating steps of the last two cycles. Staging steps and attention points before
  // the last of their query reach no accumulator bank.
  assign issued_valid_d0 = head_issue_i && !head_tag_i.stage_low
      && !(head_tag_i.attn && !head_tag_i.point_last);

  assign issued_d0 = '{c_buffer: head_tag_i.c_buffer, bank: head_bank, pixel: head_tag_i.pixel};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_q1 <= 1'b0;
      issued_valid_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      issued_valid_q1 <= 1'b0;
      issued_valid_q2 <= 1'b0;
    end else begin
      issued_valid_q1 <= issued_valid_d0;
      issued_valid_q2 <= issued_valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issued_valid_d0) begin
      issued_q1 <= issued_d0;
    end
    if (issued_valid_q1) begin
      issued_q2 <= issued_q1;
    end
  end

endmodule
