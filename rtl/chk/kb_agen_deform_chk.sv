module kb_agen_deform_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           cmd_all_clear_i,
    input logic                           seq_agen_step_valid_i,
    input logic                           seq_agen_step_ready_o,
    input logic                           agen_gather_sample_valid_o,
    input kb_sample_t                     agen_gather_sample_o,
    input kb_gather_line_t                agen_gather_line_o,
    input logic                           agen_gather_sample_ready_i,
    input logic                           dma_spad_wr_valid_i,
    input kb_dma_wr_t                     dma_spad_wr_i,
    input logic                           vpu_agen_ofs_wr_valid_i,
    input logic                           accept,
    input logic                           read_fire,
    input logic                           ofs_write,
    input logic                           even_write,
    input logic                           odd_write,
    input logic            [OfsAddrW-1:0] ofs_write_addr,
    input logic                           agen_cmd_o_free_o,
    input logic                           o_done_accept
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Corners = 4;

  logic dma_write;

  assign dma_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstOfs);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // offset buffer port
  a_one_writer :
  assert property (!(dma_write && vpu_agen_ofs_wr_valid_i));

  a_read_or_write :
  assert property (!(read_fire && ofs_write));

  a_word_by_parity :
  assert property (ofs_write |-> (even_write == !ofs_write_addr[0])
                   && (odd_write == (ofs_write_addr[0] || (ofs_write_addr[1:0] == 2'd2))));

  a_mask_word_copied :
  assert property (ofs_write && (ofs_write_addr[1:0] == 2'd2) |-> even_write && odd_write);

  // O release, one pulse after the last reader's last step
  a_o_free_after_last_step :
  assert property (agen_cmd_o_free_o == $past(o_done_accept && !cmd_all_clear_i));

  // sample port
  a_sample_held :
  assert property (agen_gather_sample_valid_o && !agen_gather_sample_ready_i && !cmd_all_clear_i
                   |=> agen_gather_sample_valid_o && $stable(
      {agen_gather_sample_o, agen_gather_line_o}
  ));

  a_sample_known :
  assert property (agen_gather_sample_valid_o |-> !$isunknown(
      {
        agen_gather_sample_o.tag,
        agen_gather_sample_o.hit,
        agen_gather_sample_o.pad,
        agen_gather_sample_o.corner_valid,
        agen_gather_sample_o.frac_y,
        agen_gather_sample_o.frac_x
      }
  ));

  a_valid_inside_image :
  assert property (agen_gather_sample_valid_o
                   |-> (agen_gather_sample_o.corner_valid & ~agen_gather_line_o.in_image) == '0);

  a_pad_without_corners :
  assert property (agen_gather_sample_valid_o
                   |-> agen_gather_sample_o.pad == (agen_gather_sample_o.corner_valid == '0));

  a_miss_reads_nothing :
  assert property (agen_gather_sample_valid_o && !agen_gather_sample_o.hit
                   |-> agen_gather_sample_o.lane[0].en == 1'b0 && agen_gather_sample_o.lane[1].en == 1'b0
                   && agen_gather_sample_o.lane[2].en == 1'b0 && agen_gather_sample_o.lane[3].en == 1'b0);

  for (genvar c = 0; c < Corners; c++) begin : g_corner
    a_hit_lane :
    assert property (agen_gather_sample_valid_o && agen_gather_sample_o.hit
                     |-> agen_gather_sample_o.lane[c].en == agen_gather_sample_o.corner_valid[c]);

    for (genvar d = c + 1; d < Corners; d++) begin : g_other
      a_lanes_distinct :
      assert property (agen_gather_sample_valid_o && agen_gather_sample_o.lane[c].en
                       && agen_gather_sample_o.lane[d].en
                       |-> agen_gather_sample_o.lane[c].bank != agen_gather_sample_o.lane[d].bank);
    end
  end

  // replay steps and absent groups carry their tag and fetch nothing
  a_plain_sample :
  assert property (agen_gather_sample_valid_o && agen_gather_sample_o.tag.replay
                   |-> agen_gather_sample_o.pad && agen_gather_sample_o.hit
                   && agen_gather_sample_o.corner_valid == '0);

  c_miss :
  cover property (agen_gather_sample_valid_o && !agen_gather_sample_o.hit);

  c_write_blocks_step :
  cover property (seq_agen_step_valid_i && ofs_write);

  c_o_free :
  cover property (agen_cmd_o_free_o);

  // test plan bins, live samples only
  logic live_sample;

  assign live_sample = agen_gather_sample_valid_o && agen_gather_sample_ready_i
      && !agen_gather_sample_o.tag.replay;

  c_sample_window_hit :
  cover property (live_sample && agen_gather_sample_o.hit && !agen_gather_sample_o.pad);

  c_sample_outside_image :
  cover property (live_sample && agen_gather_line_o.in_image == '0);

  c_sample_integer_position :
  cover property (live_sample && agen_gather_sample_o.integer_pos && !agen_gather_sample_o.pad);

  c_corner_00_outside :
  cover property (live_sample && !agen_gather_sample_o.pad && !agen_gather_line_o.in_image[0]);

  c_corner_01_outside :
  cover property (live_sample && !agen_gather_sample_o.pad && !agen_gather_line_o.in_image[1]);

  c_corner_10_outside :
  cover property (live_sample && !agen_gather_sample_o.pad && !agen_gather_line_o.in_image[2]);

  c_corner_11_outside :
  cover property (live_sample && !agen_gather_sample_o.pad && !agen_gather_line_o.in_image[3]);

endmodule
