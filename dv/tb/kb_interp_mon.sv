module kb_interp_mon
  import kb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_all_clear_i,
    input logic         gather_interp_valid_i,
    input kb_blend_in_t gather_interp_i,
    input logic         interp_mac_valid_o,
    input kb_act_vec_t  interp_mac_o
);

  import "DPI-C" function void kb_sampler_edge(
    input bit reset,
    input bit clear,
    input bit in_valid,
    input bit [31:0] in_tag,
    input bit [4*ActWordW-1:0] in_corner,
    input bit [3:0] in_corner_valid,
    input bit [7:0] in_frac_y,
    input bit [7:0] in_frac_x,
    input bit [7:0] in_mask,
    input bit in_mask_en,
    input bit in_integer_pos,
    input bit in_int4,
    input bit in_pad,
    input bit [7:0] in_pad_value,
    input bit out_valid,
    input bit [31:0] out_tag,
    input bit out_int4,
    input bit [2*ActWordW-1:0] out_data
  );

  // tag fields the monitor decodes, pixel in the low bits
  function automatic bit [31:0] tag_word(kb_step_tag_t tag);
    return {
      (11 - QueryPointW)'(0),
      tag.query_last_point,
      tag.roi,
      tag.point_last,
      tag.attn,
      tag.instr_last,
      tag.a_buffer,
      tag.a_done,
      tag.c_done,
      tag.acc_map_low,
      tag.replay_write,
      tag.replay,
      tag.stage_low,
      tag.first_pass,
      tag.pass_start,
      tag.c_buffer,
      tag.pixel
    };
  endfunction

  bit [31:0] in_tag;
  bit [31:0] out_tag;
  assign in_tag  = tag_word(gather_interp_i.tag);
  assign out_tag = tag_word(interp_mac_o.tag);

  // every edge is reported, so the monitor counts cycles itself and sees every reset
  always @(posedge clk_i) begin
    kb_sampler_edge(!rst_ni, cmd_all_clear_i, gather_interp_valid_i, in_tag, gather_interp_i.corner,
                    gather_interp_i.corner_valid, 8'(gather_interp_i.frac_y),
                    8'(gather_interp_i.frac_x), gather_interp_i.mask, gather_interp_i.mask_en,
                    gather_interp_i.integer_pos, gather_interp_i.int4, gather_interp_i.pad,
                    gather_interp_i.pad_value, interp_mac_valid_o, out_tag, interp_mac_o.int4,
                    interp_mac_o.data);
  end

endmodule

bind kb_interp kb_interp_mon u_interp_mon (.*);
