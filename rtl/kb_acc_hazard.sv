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

  logic issued_q;
  logic issued_parity_q;

  // verilator lint_off UNUSEDSIGNAL
  kb_step_tag_t unused_tag;
  assign unused_tag   = head_tag_i;
  // verilator lint_on UNUSEDSIGNAL

  // same-parity steps on consecutive cycles would meet on one accumulator bank
  assign head_clear_o = !issued_q || (head_tag_i.pixel[0] != issued_parity_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= head_issue_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_parity_q <= 1'b0;
    end else if (head_issue_i) begin
      issued_parity_q <= head_tag_i.pixel[0];
    end
  end

endmodule
