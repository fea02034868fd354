module kb_host_if_chk
  import kb_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          apb_psel_i,
    input logic                          apb_penable_i,
    input logic                          apb_pwrite_i,
    input logic           [ApbAddrW-1:0] apb_paddr_i,
    input logic           [ApbDataW-1:0] apb_pwdata_i,
    input logic           [         3:0] apb_pstrb_i,
    input logic           [ApbDataW-1:0] apb_prdata_o,
    input logic                          apb_pready_o,
    input logic                          apb_pslverr_o,
    input kb_host_cmd_t                  host_cmd_pulse_o,
    input logic           [    IntW-1:0] int_status_q,
    input logic           [    IntW-1:0] int_enable_q,
    input logic                          irq_o,
    input kb_cmd_status_t                cmd_host_status_i,
    input logic           [         7:0] err_code_q,
    input logic                          mac_host_fire_i,
    input kb_stall_t                     gather_host_stall_i,
    input logic           [         4:0] dma_host_reads_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned StepLag = 4;

  logic transfer_open;

  // a transfer stays open from its setup phase until the access phase completes
  assign transfer_open = apb_psel_i && !(apb_penable_i && apb_pready_o);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // no transfer is accepted in reset, checked from the first edge that saw the reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_ni |=> !apb_pready_o);

  // requester rules, assumed by the completer
  a_setup_then_access :
  assert property (apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);

  a_access_after_setup :
  assert property (apb_psel_i && apb_penable_i |-> $past(apb_psel_i));

  a_select_held :
  assert property (transfer_open |=> apb_psel_i);

  a_request_stable :
  assert property (transfer_open |=> $stable(apb_paddr_i) && $stable(apb_pwrite_i));

  a_write_data_stable :
  assert property (transfer_open && apb_pwrite_i |=> $stable(apb_pwdata_i) && $stable(apb_pstrb_i));

  // completer rules
  a_ready_only_in_access :
  assert property (apb_pready_o |-> apb_psel_i && apb_penable_i);

  a_no_wait_state :
  assert property (apb_psel_i && !apb_penable_i |=> apb_pready_o);

  a_response_known :
  assert property (apb_pready_o |-> !$isunknown({apb_pslverr_o, apb_prdata_o}));

  a_write_reads_zero :
  assert property (apb_pready_o && apb_pwrite_i |-> apb_prdata_o == '0);

  a_pulses_one_hot :
  assert property ($onehot0(host_cmd_pulse_o));

  // interrupt line follows the enabled status bits
  a_irq_level :
  assert property (irq_o == |(int_status_q & int_enable_q));

  a_irq_known :
  assert property (!$isunknown(irq_o));

  c_refused_write :
  cover property (apb_pready_o && apb_pwrite_i && apb_pslverr_o);

  c_irq :
  cover property ($rose(irq_o));

  // at most one stall cause a cycle, and never more reads than read IDs
  a_stall_onehot :
  assert property ($onehot0(gather_host_stall_i));

  // PERF_MAC counts a step when the cycle its sample left the queue was counted
  a_step_lag :
  assert property (mac_host_fire_i |-> $past(gather_host_stall_i == '0, StepLag));

  a_reads_in_range :
  assert property (!$isunknown(dma_host_reads_i) && int'(dma_host_reads_i) <= AxiReadIds);

  // a halted block always shows the code of its error, in every cycle a read can sample
  a_halted_has_code :
  assert property (cmd_host_status_i.halted |-> err_code_q != ErrNone);

endmodule
