module kb_agen_deform_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            clk_i,
    input logic            rst_ni,
    input logic            cmd_all_clear_i,
    input logic            seq_agen_step_valid_i,
    input logic            seq_agen_step_ready_o,
    input logic            agen_gather_sample_valid_o,
    input kb_sample_t      agen_gather_sample_o,
    input kb_gather_line_t agen_gather_line_o,
    input logic            agen_gather_sample_ready_i,
    input logic            dma_spad_wr_valid_i,
    input kb_dma_wr_t      dma_spad_wr_i,
    input logic            vpu_agen_ofs_wr_valid_i,
    input logic            accept,
    input logic            ofs_write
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
  assert property (!(accept && ofs_write));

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

  c_miss :
  cover property (agen_gather_sample_valid_o && !agen_gather_sample_o.hit);

  c_write_blocks_step :
  cover property (seq_agen_step_valid_i && ofs_write);

endmodule
