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

  typedef struct packed {
    logic              valid;
    logic              c_buffer;
    logic              first_pass;
    logic              map_low;
    logic [PixelW-1:0] pixel;
  } input_step_t;

  input_step_t input_q1;
  input_step_t input_q2;
  logic        step_reads;

  function automatic logic bank_of(logic [1:0] pixel_low, logic map_low);
    return map_low ? pixel_low[0] : pixel_low[1];
  endfunction

  assign step_reads = interp_mac_valid_i && !interp_mac_i.tag.first_pass;

  // steps that entered the array one and two cycles earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q1 <= '0;
      input_q2 <= '0;
    end else if (cmd_all_clear_i) begin
      input_q1 <= '0;
      input_q2 <= '0;
    end else begin
      input_q1 <= '{
          valid: interp_mac_valid_i,
          c_buffer: interp_mac_i.tag.c_buffer,
          first_pass: interp_mac_i.tag.first_pass,
          map_low: interp_mac_i.tag.acc_map_low,
          pixel: interp_mac_i.tag.pixel
      };
      input_q2 <= input_q1;
    end
  end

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

  // accumulator rules at the array input, where every step arrives at fixed latency
  a_acc_bank_rule :
  assert property (step_reads && input_q2.valid && (input_q2.c_buffer == interp_mac_i.tag.c_buffer)
      |-> bank_of(
      input_q2.pixel[1:0], input_q2.map_low
  ) != bank_of(
      interp_mac_i.tag.pixel[1:0], interp_mac_i.tag.acc_map_low
  ));

  a_acc_pixel_rule :
  assert property (step_reads |-> !(input_q1.valid
      && (input_q1.c_buffer == interp_mac_i.tag.c_buffer) && (input_q1.pixel == interp_mac_i.tag.pixel))
      && !(input_q2.valid && (input_q2.c_buffer == interp_mac_i.tag.c_buffer)
      && (input_q2.pixel == interp_mac_i.tag.pixel)));

  a_no_staging_step :
  assert property (interp_mac_valid_i |-> !interp_mac_i.tag.stage_low);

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

  // read at the input, carry-save pair two cycles later
  a_read_is_input :
  assert property (mac_acc_read_valid_o == interp_mac_valid_i);

  a_fire_follows_read :
  assert property (mac_host_fire_o == input_q1.valid);

  a_csa_follows_read :
  assert property (mac_acc_csa_valid_o == input_q2.valid);

  a_csa_matches_read :
  assert property (mac_acc_csa_valid_o |-> (mac_acc_csa_o.pixel == input_q2.pixel)
      && (mac_acc_csa_o.c_buffer == input_q2.c_buffer)
      && (mac_acc_csa_o.first_pass == input_q2.first_pass));

endmodule
