module kb_agen_deform_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             cmd_all_clear_i,
    input logic                             seq_agen_step_valid_i,
    input logic                             seq_agen_step_ready_o,
    input logic                             agen_gather_sample_valid_o,
    input kb_sample_t                       agen_gather_sample_o,
    input kb_gather_line_t                  agen_gather_line_o,
    input logic                             agen_gather_sample_ready_i,
    input logic                             dma_spad_wr_valid_i,
    input kb_dma_wr_t                       dma_spad_wr_i,
    input logic                             vpu_agen_ofs_wr_valid_i,
    input logic                             accept,
    input logic                             read_fire,
    input logic                             ofs_write,
    input logic                             even_write,
    input logic                             odd_write,
    input logic            [  OfsAddrW-1:0] ofs_write_addr,
    input logic                             agen_cmd_o_free_o,
    input logic                             agen_cmd_o_free_half_o,
    input logic                             o_done_accept,
    input logic                             record_write,
    input logic                             even_read,
    input logic                             odd_read,
    input logic                             ref_even,
    input logic                             ref_odd,
    input logic                             ref_grant,
    input logic                             ref_request_fire,
    input logic                             ref_request_half,
    input logic                             attn_step_valid,
    input logic            [HalfWidthW-1:0] attn_window_h,
    input logic            [HalfWidthW-1:0] attn_window_w,
    input kb_step_t                         seq_agen_step_i,
    input kb_deform_step_t                  seq_agen_deform_i,
    input kb_attn_step_t                    seq_agen_attn_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // what an ROI sample must become: the step's position with no offset, its weight 256 / s^2
  typedef struct {
    bit                         roi;
    logic signed [AttnPosW-1:0] pos_y;
    logic signed [AttnPosW-1:0] pos_x;
    logic [1:0]                 samples_log2;
    bit                         window_empty;
  } roi_expect_t;

  roi_expect_t roi_expect_q[$];
  roi_expect_t roi_head;
  logic        sample_fire;
  logic        roi_out;

  localparam int unsigned Corners = 4;

  logic       dma_write;
  logic       even_use;
  logic       odd_use;
  logic [1:0] half_busy_q;

  assign dma_write = dma_spad_wr_valid_i && (dma_spad_wr_i.dst == DstOfs);
  assign even_use  = (read_fire && even_read) || (ref_even && ref_grant);
  assign odd_use   = (read_fire && odd_read) || (ref_odd && ref_grant);

  // An attention half is in use from its reference request to its release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_busy_q <= '0;
    end else if (cmd_all_clear_i) begin
      half_busy_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (ref_request_fire && (ref_request_half == 1'(h))) begin
          half_busy_q[h] <= 1'b1;
        end else if (agen_cmd_o_free_o && (agen_cmd_o_free_half_o == 1'(h))) begin
          half_busy_q[h] <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // offset buffer port
  a_one_writer :
  assert property (!(dma_write && vpu_agen_ofs_wr_valid_i));

  a_even_read_or_write :
  assert property (!(even_use && even_write));

  a_odd_read_or_write :
  assert property (!(odd_use && odd_write));

  a_one_reader :
  assert property (!(read_fire && even_read && ref_even && ref_grant)
                   && !(read_fire && odd_read && ref_odd && ref_grant));

  a_word_by_parity :
  assert property (ofs_write && !record_write |-> (even_write == !ofs_write_addr[0])
                   && (odd_write == (ofs_write_addr[0] || (ofs_write_addr[1:0] == 2'd2))));

  a_mask_word_copied :
  assert property (ofs_write && !record_write && (ofs_write_addr[1:0] == 2'd2)
                   |-> even_write && odd_write);

  // an attention half is one memory, and the DMA never writes a half in use
  a_record_one_memory :
  assert property (record_write
                   |-> (even_write == !dma_spad_wr_i.bank[0]) && (odd_write == dma_spad_wr_i.bank[0]));

  a_record_half_free :
  assert property (record_write |-> !half_busy_q[dma_spad_wr_i.bank[0]]);

  a_request_half_free :
  assert property (ref_request_fire |-> !half_busy_q[ref_request_half]);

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
  assert property (agen_gather_sample_valid_o && !agen_gather_sample_o.tag.attn
                   |-> agen_gather_sample_o.pad == (agen_gather_sample_o.corner_valid == '0));

  // every attention point is blended, scaled by its weight, and so is every ROI sample with
  // more than one sample to a bin
  a_attn_blended :
  assert property (agen_gather_sample_valid_o && agen_gather_sample_o.tag.attn
                   |-> !agen_gather_sample_o.pad && !agen_gather_sample_o.integer_pos
                   && (agen_gather_sample_o.mask_en || agen_gather_sample_o.tag.roi));

  // ROI samples read no record and keep the step's position
  a_roi_no_record :
  assert property (accept && seq_agen_step_i.tag.roi |-> !read_fire);

  assign sample_fire = agen_gather_sample_valid_o && agen_gather_sample_ready_i && !cmd_all_clear_i;
  always_comb begin
    roi_head = '{default: '0};
    if (roi_expect_q.size() != 0) begin
      roi_head = roi_expect_q[0];
    end
  end
  assign roi_out = sample_fire && agen_gather_sample_o.tag.roi;

  a_roi_in_order :
  assert property (sample_fire |-> roi_expect_q.size() != 0
                   && roi_head.roi == agen_gather_sample_o.tag.roi);

  a_roi_position :
  assert property (roi_out
                   |-> agen_gather_line_o.y0 == CoordW'(roi_head.pos_y >>> FracW)
                   && agen_gather_line_o.x0 == CoordW'(roi_head.pos_x >>> FracW)
                   && agen_gather_sample_o.frac_y == roi_head.pos_y[FracW-1:0]
                   && agen_gather_sample_o.frac_x == roi_head.pos_x[FracW-1:0]);

  a_roi_weight :
  assert property (roi_out
                   |-> agen_gather_sample_o.mask_en == (roi_head.samples_log2 != '0)
                   && (!agen_gather_sample_o.mask_en
                   || agen_gather_sample_o.mask == 8'(9'd256 >> (2 * roi_head.samples_log2))));

  // an empty window leaves every corner to the gather buffer's line reads
  a_roi_empty_window :
  assert property (roi_out && roi_head.window_empty
                   |-> agen_gather_sample_o.hit == (agen_gather_sample_o.corner_valid == '0));

  c_roi_hit :
  cover property (roi_out && agen_gather_sample_o.hit && (agen_gather_sample_o.corner_valid != '0));

  c_roi_miss :
  cover property (roi_out && !agen_gather_sample_o.hit);

  c_roi_empty_window :
  cover property (roi_out && roi_head.window_empty);

  c_roi_outside :
  cover property (roi_out && (agen_gather_line_o.in_image == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      roi_expect_q.delete();
    end else if (cmd_all_clear_i) begin
      roi_expect_q.delete();
    end else begin
      if (sample_fire && (roi_expect_q.size() != 0)) begin
        void'(roi_expect_q.pop_front());
      end
      if (accept) begin
        roi_expect_q.push_back(
            '{roi: seq_agen_step_i.tag.roi, pos_y: seq_agen_attn_i.base_y,
            pos_x: seq_agen_attn_i.base_x, samples_log2: seq_agen_attn_i.samples_log2,
            window_empty: (seq_agen_deform_i.window_w == '0) || (seq_agen_deform_i.window_h == '0)
            });
      end
    end
  end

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

  logic live_attn;

  assign live_attn = live_sample && agen_gather_sample_o.tag.attn;

  c_attn_hit :
  cover property (live_attn && agen_gather_sample_o.hit && (agen_gather_sample_o.corner_valid != '0));

  c_attn_miss :
  cover property (live_attn && !agen_gather_sample_o.hit);

  c_attn_empty_window :
  cover property (attn_step_valid && ((attn_window_h == '0) || (attn_window_w == '0)));

  c_attn_integer_position :
  cover property (live_attn && (agen_gather_line_o.in_image != '0)
                  && (agen_gather_sample_o.frac_y == '0) && (agen_gather_sample_o.frac_x == '0));

  c_attn_outside :
  cover property (live_attn && (agen_gather_line_o.in_image == '0));

  c_attn_write_other_half :
  cover property (record_write && (even_use || odd_use));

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
