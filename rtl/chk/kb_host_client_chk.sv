module kb_host_client_chk
  import kb_pkg::*;
#(
    parameter bit EccInt = 1'b0
) (
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          host_client_select_i,
    input logic                          host_client_commit_i,
    input logic                          client_host_busy_o,
    input kb_host_cmd_t                  host_cmd_pulse_o,
    input kb_cmd_status_t                cmd_host_status_i,
    input logic           [    IntW-1:0] int_status_q,
    input logic           [    IntW-1:0] int_enable_q,
    input logic           [RingIdxW-1:0] tail_q,
    input logic           [         7:0] err_code_q,
    input logic                          irq_o
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // interrupt line follows the enabled status bits of this client
  a_irq_level :
  assert property (irq_o == |(int_status_q & int_enable_q));

  a_irq_low_in_reset :
  assert property (disable iff (1'b0) !rst_ni |=> !irq_o);

  // only client 0 has the ECC_CE bit
  if (!EccInt) begin : g_no_ecc_bit
    a_ecc_bit_absent :
    assert property (!int_status_q[IntEccCe] && !int_enable_q[IntEccCe]);
  end

  // pulses come only from a committed write to this client's half
  a_pulse_selected :
  assert property (host_cmd_pulse_o != '0 |-> host_client_select_i && host_client_commit_i);

  // ABORT and ERR_CLR may be written together, a ring write comes from another register
  a_ring_reset_alone :
  assert property (host_cmd_pulse_o.ring_reset |-> !host_cmd_pulse_o.abort_request
      && !host_cmd_pulse_o.error_clear);

  // a halted client always shows the code of its error, in every cycle a read can sample
  a_halted_has_code :
  assert property (cmd_host_status_i.halted |-> err_code_q != ErrNone);

  // a saved context keeps the client busy
  a_context_busy :
  assert property (cmd_host_status_i.preempted |-> client_host_busy_o);

  // an abort leaves the ring empty
  a_abort_empties_ring :
  assert property (cmd_host_status_i.abort_event |=> tail_q == $past(cmd_host_status_i.head));

  c_irq :
  cover property ($rose(irq_o));

  c_abort_event :
  cover property (cmd_host_status_i.abort_event);

endmodule
