module kb_mac_array_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk_i,
    input logic               rst_ni,
    input logic               cmd_all_clear_i,
    input logic               interp_mac_valid_i,
    input kb_act_vec_t        interp_mac_i,
    input logic               seq_mac_shadow_we_i,
    input logic         [3:0] seq_mac_shadow_row_i,
    input logic               mac_seq_swap_o,
    input logic               mac_acc_read_valid_o,
    input kb_acc_read_t       mac_acc_read_o,
    input logic               mac_acc_csa_valid_o,
    input kb_acc_csa_t        mac_acc_csa_o,
    input logic               mac_host_fire_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_controls_known :
  assert property (!$isunknown(
      {
        cmd_all_clear_i,
        interp_mac_valid_i,
        seq_mac_shadow_we_i,
        mac_seq_swap_o,
        mac_acc_read_valid_o,
        mac_acc_csa_valid_o,
        mac_host_fire_o
      }
  ));

  a_step_known :
  assert property (interp_mac_valid_i |-> !$isunknown({interp_mac_i.tag, interp_mac_i.int4}));

  a_shadow_row_known :
  assert property (seq_mac_shadow_we_i |-> !$isunknown(seq_mac_shadow_row_i));

  a_csa_known :
  assert property (mac_acc_csa_valid_o |-> !$isunknown(mac_acc_csa_o));

  // accumulator parity rule at the array input
  a_parity_rule :
  assert property (interp_mac_valid_i && $past(
      interp_mac_valid_i
  ) && !$past(
      cmd_all_clear_i
  ) |-> interp_mac_i.tag.pixel[0] != $past(
      interp_mac_i.tag.pixel[0]
  ));

  // A row written in the cycle a pass-start step takes the shadow block lands after the copy,
  // so the feeder may start the next block there. Completeness of each block is checked at
  // the feeder, which knows the block boundaries.
  c_write_on_swap :
  cover property (interp_mac_valid_i && interp_mac_i.tag.pass_start && seq_mac_shadow_we_i);

  a_swap_pulse :
  assert property (!$past(
      cmd_all_clear_i
  ) |-> mac_seq_swap_o == $past(
      interp_mac_valid_i && interp_mac_i.tag.pass_start
  ));

  // read in stage 1, carry-save pair one cycle later
  a_fire_is_read :
  assert property (mac_host_fire_o == mac_acc_read_valid_o);

  a_csa_follows_read :
  assert property (!$past(cmd_all_clear_i) |-> mac_acc_csa_valid_o == $past(mac_acc_read_valid_o));

  a_csa_matches_read :
  assert property (mac_acc_csa_valid_o |-> mac_acc_csa_o.pixel == $past(
      mac_acc_read_o.pixel
  ) && mac_acc_csa_o.c_buffer == $past(
      mac_acc_read_o.c_buffer
  ) && mac_acc_csa_o.first_pass == $past(
      mac_acc_read_o.first_pass
  ));

endmodule
