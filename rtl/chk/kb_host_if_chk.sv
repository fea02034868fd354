module kb_host_if_chk
  import kb_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            apb_psel_i,
    input logic                            apb_penable_i,
    input logic                            apb_pwrite_i,
    input logic            [ ApbAddrW-1:0] apb_paddr_i,
    input logic            [ ApbDataW-1:0] apb_pwdata_i,
    input logic            [          3:0] apb_pstrb_i,
    input logic            [ ApbDataW-1:0] apb_prdata_o,
    input logic                            apb_pready_o,
    input logic                            apb_pslverr_o,
    input kb_host_cmd_t    [  Clients-1:0] host_cmd_pulse_o,
    input kb_client_ctrl_t                 host_cmd_client_o,
    input logic            [  Clients-1:0] irq_o,
    input logic                            mac_host_fire_i,
    input kb_stall_t                       gather_host_stall_i,
    input logic            [          4:0] dma_host_reads_i,
    input kb_ecc_event_t                   spad_host_ecc_event_i,
    input kb_ecc_event_t                   wspad_host_ecc_event_i,
    input kb_ecc_taken_t                   spad_host_inject_taken_i,
    input kb_ecc_taken_t                   wspad_host_inject_taken_i,
    input kb_ecc_inject_t                  host_spad_inject_o,
    input logic                            ecc_ce_o,
    input logic                            ecc_ue_o,
    input logic                            ecc_clear,
    input logic                            inject_we,
    input logic                            inject_taken,
    input logic            [          3:0] ecc_status_q,
    input logic                            ecc_ce_loc_valid,
    input logic                            ecc_ue_loc_valid,
    input logic            [EccCountW-1:0] ecc_count_act_q,
    input logic            [EccCountW-1:0] ecc_count_wgt_q
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned StepLag = 5;
  localparam kb_client_ctrl_t ClientCtrlReset = '{high: '0, preempt: 1'b1};

  logic transfer_open;
  logic setup_phase;
  logic upper_unmapped;
  logic client_ctrl_write;
  logic ecc_ce_any;
  logic ecc_ue_any;
  logic [EccCountW:0] count_act_expected;
  logic [EccCountW:0] count_wgt_expected;

  // a transfer stays open from its setup phase until the access phase completes
  assign transfer_open = apb_psel_i && !(apb_penable_i && apb_pready_o);

  assign setup_phase   = apb_psel_i && !apb_penable_i;

  // client 1's half answers only at the offsets of the client registers
  function automatic logic client_offset(input logic [ApbAddrW-4:0] word_index);
    return {1'b0, word_index, 2'b00} inside {RegCtrl, RegStatus, RegIntStatus,
        RegIntEnable, RegRingBaseLo, RegRingBaseHi, RegRingSize, RegRingHead, RegRingTail,
        RegErrCode, RegErrIndex, RegErrRoi};
  endfunction

  assign upper_unmapped = apb_paddr_i[ApbAddrW-1] && !client_offset(apb_paddr_i[ApbAddrW-2:2]);
  assign client_ctrl_write = apb_pready_o && apb_pwrite_i && !apb_pslverr_o
      && ({apb_paddr_i[ApbAddrW-1:2], 2'b00} == RegClientCtrl);

  assign ecc_ce_any = spad_host_ecc_event_i.ce || wspad_host_ecc_event_i.ce;
  assign ecc_ue_any = spad_host_ecc_event_i.ue || wspad_host_ecc_event_i.ue;
  assign count_act_expected = (ecc_clear ? '0 : {1'b0, ecc_count_act_q})
      + (EccCountW + 1)'(spad_host_ecc_event_i.ce ? spad_host_ecc_event_i.ce_count : '0);
  assign count_wgt_expected = (ecc_clear ? '0 : {1'b0, ecc_count_wgt_q})
      + (EccCountW + 1)'(wspad_host_ecc_event_i.ce ? wspad_host_ecc_event_i.ce_count : '0);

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

  // refused offsets of client 1's half: error, read data zero and no effect
  a_upper_unmapped_refused :
  assert property (setup_phase && upper_unmapped |=> apb_pslverr_o && apb_prdata_o == '0);

  a_upper_unmapped_no_pulse :
  assert property (apb_pready_o && upper_unmapped |-> host_cmd_pulse_o == '0);

  // a write reaches only the client of its own half
  for (genvar c = 0; c < Clients; c++) begin : g_client
    a_pulse_own_half :
    assert property (host_cmd_pulse_o[c] != '0 |-> apb_pready_o && apb_pwrite_i
        && (apb_paddr_i[ApbAddrW-1] == ClientW'(c)));

    c_irq :
    cover property ($rose(irq_o[c]));
  end

  a_irq_known :
  assert property (!$isunknown(irq_o));

  // CLIENT_CTRL comes out of reset with preemption enabled and changes only by its own write
  a_client_ctrl_reset :
  assert property (disable iff (1'b0) !rst_ni |=> host_cmd_client_o == ClientCtrlReset);

  a_client_ctrl_written :
  assert property (!$stable(host_cmd_client_o) |-> $past(client_ctrl_write));

  c_refused_write :
  cover property (apb_pready_o && apb_pwrite_i && apb_pslverr_o);

  c_upper_unmapped :
  cover property (apb_pready_o && upper_unmapped);

  c_both_irq :
  cover property (irq_o == '1);

  c_client_ctrl_write :
  cover property (client_ctrl_write);

  // at most one stall cause a cycle, and never more reads than read IDs
  a_stall_onehot :
  assert property ($onehot0(gather_host_stall_i));

  // PERF_MAC counts a step when the cycle its sample left the queue was counted
  a_step_lag :
  assert property (mac_host_fire_i |-> $past(gather_host_stall_i == '0, StepLag));

  a_reads_in_range :
  assert property (!$isunknown(dma_host_reads_i) && int'(dma_host_reads_i) <= AxiReadIds);

  // fault outputs, one cycle after each cycle with an event, low in reset
  a_ecc_ce_follows :
  assert property (ecc_ce_any |=> ecc_ce_o);

  a_ecc_ce_quiet :
  assert property (!ecc_ce_any |=> !ecc_ce_o);

  a_ecc_ue_follows :
  assert property (ecc_ue_any |=> ecc_ue_o);

  a_ecc_ue_quiet :
  assert property (!ecc_ue_any |=> !ecc_ue_o);

  a_ecc_outputs_low_in_reset :
  assert property (disable iff (1'b0) !rst_ni |=> !ecc_ce_o && !ecc_ue_o);

  // a corrected event carries at least one corrected codeword
  a_ecc_ce_count_nonzero :
  assert property (spad_host_ecc_event_i.ce |-> spad_host_ecc_event_i.ce_count != '0);

  a_ecc_wgt_ce_count_nonzero :
  assert property (wspad_host_ecc_event_i.ce |-> wspad_host_ecc_event_i.ce_count != '0);

  // sticky bits and counts change only with an event or ECC_CLR
  a_ecc_status_sticky :
  assert property (!ecc_clear |=> (ecc_status_q & $past(ecc_status_q)) == $past(ecc_status_q));

  a_ecc_status_set :
  assert property (ecc_ce_any || ecc_ue_any |=> ecc_status_q != '0);

  a_ecc_count_act :
  assert property (1'b1 |=> ecc_count_act_q == ($past(
      count_act_expected[EccCountW]
  ) ? '1 : $past(
      count_act_expected[EccCountW-1:0]
  )));

  a_ecc_count_wgt :
  assert property (1'b1 |=> ecc_count_wgt_q == ($past(
      count_wgt_expected[EccCountW]
  ) ? '1 : $past(
      count_wgt_expected[EccCountW-1:0]
  )));

  a_ecc_count_no_decrease :
  assert property (!ecc_clear |=> ecc_count_act_q >= $past(
      ecc_count_act_q
  ) && ecc_count_wgt_q >= $past(
      ecc_count_wgt_q
  ));

  a_ecc_count_saturates :
  assert property (!ecc_clear && (ecc_count_act_q == '1) |=> ecc_count_act_q == '1);

  // location VALID rises only with an event of its kind, and stays until ECC_CLR
  a_ecc_ce_loc_rise :
  assert property (!ecc_ce_loc_valid ##1 ecc_ce_loc_valid |-> $past(ecc_ce_any));

  a_ecc_ue_loc_rise :
  assert property (!ecc_ue_loc_valid ##1 ecc_ue_loc_valid |-> $past(ecc_ue_any));

  a_ecc_ce_loc_kept :
  assert property (ecc_ce_loc_valid && !ecc_clear |=> ecc_ce_loc_valid);

  a_ecc_ue_loc_kept :
  assert property (ecc_ue_loc_valid && !ecc_clear |=> ecc_ue_loc_valid);

  a_ecc_ce_loc_event :
  assert property (ecc_ce_any |=> ecc_ce_loc_valid);

  a_ecc_ue_loc_event :
  assert property (ecc_ue_any |=> ecc_ue_loc_valid);

  // an injection is taken only while armed, by the scratchpad it names
  a_inject_taken_armed :
  assert property (spad_host_inject_taken_i.valid |-> host_spad_inject_o.arm
      && host_spad_inject_o.mem == EccMemAct);

  a_inject_wgt_taken_armed :
  assert property (wspad_host_inject_taken_i.valid |-> host_spad_inject_o.arm
      && host_spad_inject_o.mem == EccMemWgt);

  // ARM clears only with a taken pulse or a write, and a write committing with it wins
  a_inject_arm_clear :
  assert property (host_spad_inject_o.arm ##1 !host_spad_inject_o.arm |-> $past(
      inject_taken || inject_we
  ));

  a_inject_arm_set :
  assert property (!host_spad_inject_o.arm ##1 host_spad_inject_o.arm |-> $past(inject_we));

  a_inject_taken_clears :
  assert property (inject_taken && !inject_we |=> !host_spad_inject_o.arm);

  c_ecc_event_on_clear :
  cover property (ecc_clear && ecc_ce_any);

  c_ecc_ue_on_clear :
  cover property (ecc_clear && ecc_ue_any);

  c_ecc_both_spads :
  cover property (spad_host_ecc_event_i.ce && wspad_host_ecc_event_i.ce);

  c_ecc_drain_event :
  cover property ((spad_host_ecc_event_i.ue && spad_host_ecc_event_i.drain)
      || (wspad_host_ecc_event_i.ue && wspad_host_ecc_event_i.drain));

  c_inject_write_on_taken :
  cover property (inject_taken && inject_we);

  c_inject_taken :
  cover property (inject_taken);

  c_ecc_count_saturated :
  cover property (ecc_count_act_q == '1 || ecc_count_wgt_q == '1);

endmodule
