module kb_interp_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_all_clear_i,
    input logic         gather_interp_valid_i,
    input kb_blend_in_t gather_interp_i,
    input logic         interp_mac_valid_o,
    input kb_act_vec_t  interp_mac_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Latency = 2;

  logic [Latency-1:0] clear_q;
  logic               clear_recent;

  // a clear in either of the last two cycles empties the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {clear_q[Latency-2:0], cmd_all_clear_i};
    end
  end

  assign clear_recent = |clear_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_valid_known :
  assert property (!$isunknown({cmd_all_clear_i, gather_interp_valid_i, interp_mac_valid_o}));

  a_input_known :
  assert property (gather_interp_valid_i |-> !$isunknown(
      {
        gather_interp_i.tag,
        gather_interp_i.corner_valid,
        gather_interp_i.frac_y,
        gather_interp_i.frac_x,
        gather_interp_i.mask_en,
        gather_interp_i.integer_pos,
        gather_interp_i.int4,
        gather_interp_i.pad
      }
  ));

  a_output_known :
  assert property (interp_mac_valid_o |-> !$isunknown(interp_mac_o));

  // fixed latency, tag carried along
  a_latency :
  assert property (!clear_recent |-> interp_mac_valid_o == $past(gather_interp_valid_i, Latency));

  a_tag_carried :
  assert property (interp_mac_valid_o |-> interp_mac_o.tag == $past(
      gather_interp_i.tag, Latency
  ) && interp_mac_o.int4 == $past(
      gather_interp_i.int4, Latency
  ));

  // Integer samples come from agen with both fractions zero.
  a_integer_fractions :
  assert property (gather_interp_valid_i && gather_interp_i.integer_pos
      |-> gather_interp_i.frac_x == '0 && gather_interp_i.frac_y == '0);

  // pad samples fill every channel
  a_pad_value :
  assert property (interp_mac_valid_o && $past(
      gather_interp_i.pad, Latency
  ) |-> interp_mac_o.data[ActWordW-1:0] == {ChanPerGroup{$past(
      gather_interp_i.pad_value, Latency
  )}});

endmodule
