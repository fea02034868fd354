module kb_interp_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        cmd_all_clear_i,
    input logic                                        gather_interp_frac_valid_i,
    input kb_blend_frac_t                              gather_interp_frac_i,
    input logic                                        gather_interp_valid_i,
    input kb_blend_in_t                                gather_interp_i,
    input logic                                        interp_mac_valid_o,
    input kb_act_vec_t                                 interp_mac_o,
    // internal
    input logic                                        valid_q1,
    input logic           [         3:0][   2*FracW:0] blend_weight_q1,
    input logic           [         3:0][ActWordW-1:0] corner_q1,
    input logic           [ActWordW-1:0]               sample_d2,
    input logic                                        replay_rd_en_d1,
    input logic           [    PixelW:0]               replay_rd_addr_d1,
    input logic                                        replay_wr_en_d2,
    input logic           [    PixelW:0]               replay_wr_addr_d2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Latency = 2;
  localparam int unsigned Corners = 4;
  localparam int unsigned ReplayWords = 2 * TilePixels;
  localparam int unsigned PointCountW = $clog2(AttnPointsMax);

  logic           [    Latency-1:0] clear_q;
  logic                             clear_recent;
  logic                             in_partner;
  logic                             in_stage_low;

  logic                             low_pending_q;
  logic           [     PixelW-1:0] low_pixel_q;
  logic                             low_replay_q;

  logic                             in_valid_q1;
  logic           [    Corners-1:0] corner_valid_q1;
  logic                             blend_q1;
  logic           [      2*FracW:0] weight_expected_q1[    Corners];
  logic                             frac_valid_q;
  kb_blend_frac_t                   frac_q;

  // attention queries at the input and in stage 2
  logic                             in_attn;
  logic                             in_last;
  logic                             in_open_q;
  logic           [     PixelW-1:0] in_pixel_q;
  logic                             in_c_buffer_q;
  logic           [PointCountW-1:0] in_points_q;
  logic                             attn_q1;
  logic                             last_q1;
  logic                             query_open_q;
  longint                           query_sum_d       [ChanPerGroup];
  longint                           query_sum_q       [ChanPerGroup];
  logic           [   ActWordW-1:0] reduced_d;
  logic           [   ActWordW-1:0] reduced_q;
  logic                             clamped_d;
  logic                             out_attn;
  int unsigned                      reduced_balance_q;

  logic           [ReplayWords-1:0] written_q;
  logic           [ReplayWords-1:0] written_now;
  logic                             reading_q;
  logic           [   ActWordW-1:0] shadow_q          [ReplayWords];
  logic           [   ActWordW-1:0] replay_expected_q;
  logic                             replay_check_q;

  function automatic logic [2*FracW:0] expected_weight(
      logic [FracW-1:0] frac_x, logic [FracW-1:0] frac_y, logic [7:0] mask, logic mask_en,
      logic corner_valid, int corner);
    int x;
    int y;
    int scale;
    x = (corner % 2 == 1) ? int'(frac_x) : 64 - int'(frac_x);
    y = (corner / 2 == 1) ? int'(frac_y) : 64 - int'(frac_y);
    scale = mask_en ? int'(mask) : 256;
    if (!corner_valid) begin
      return '0;
    end
    return (2 * FracW + 1)'((x * y * scale + 128) >> 8);
  endfunction

  // a clear in either of the last two cycles empties the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {clear_q[Latency-2:0], cmd_all_clear_i};
    end
  end

  assign clear_recent = |clear_q;

  assign in_stage_low = gather_interp_valid_i && gather_interp_i.tag.stage_low;
  assign in_partner = gather_interp_valid_i && gather_interp_i.tag.acc_map_low
      && !gather_interp_i.tag.stage_low && !gather_interp_i.tag.attn;

  // stage_low step waiting for its partner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_pending_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      low_pending_q <= 1'b0;
    end else if (gather_interp_valid_i) begin
      low_pending_q <= gather_interp_i.tag.stage_low;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_stage_low) begin
      low_pixel_q  <= gather_interp_i.tag.pixel;
      low_replay_q <= gather_interp_i.tag.replay;
    end
  end

  // corner flags of the step in stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q1 <= 1'b0;
    end else begin
      in_valid_q1 <= gather_interp_valid_i && !cmd_all_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_interp_valid_i) begin
      corner_valid_q1 <= gather_interp_i.corner_valid;
      blend_q1 <= !gather_interp_i.pad && !gather_interp_i.tag.replay
          && !(gather_interp_i.integer_pos && !gather_interp_i.mask_en);
    end
  end

  // corner weights from the fractions of stage 1, for the weights formed a cycle earlier
  always_ff @(posedge clk_i) begin
    if (gather_interp_valid_i) begin
      for (int i = 0; i < Corners; i++) begin
        weight_expected_q1[i] <= expected_weight(
            gather_interp_i.frac_x,
            gather_interp_i.frac_y,
            gather_interp_i.mask,
            gather_interp_i.mask_en,
            gather_interp_i.corner_valid[i],
            i
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_valid_q <= 1'b0;
    end else begin
      frac_valid_q <= gather_interp_frac_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    frac_q <= gather_interp_frac_i;
  end

  // query open at the input, its pixel and its points so far
  assign in_attn = gather_interp_valid_i && gather_interp_i.tag.attn;
  assign in_last = in_attn && gather_interp_i.tag.point_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q   <= 1'b0;
      in_points_q <= '0;
    end else if (cmd_all_clear_i) begin
      in_open_q   <= 1'b0;
      in_points_q <= '0;
    end else if (in_attn) begin
      in_open_q   <= !gather_interp_i.tag.point_last;
      in_points_q <= gather_interp_i.tag.point_last ? '0 : in_points_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_attn) begin
      in_pixel_q    <= gather_interp_i.tag.pixel;
      in_c_buffer_q <= gather_interp_i.tag.c_buffer;
    end
  end

  // reference sum of the query in stage 2, from the operands of stage 1
  always_ff @(posedge clk_i) begin
    if (gather_interp_valid_i) begin
      attn_q1 <= gather_interp_i.tag.attn;
      last_q1 <= gather_interp_i.tag.point_last;
    end
  end

  always_comb begin
    longint sum;
    longint rounded;
    clamped_d = 1'b0;
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      sum = query_open_q ? query_sum_q[ch] : 0;
      for (int i = 0; i < Corners; i++) begin
        sum += longint'(signed'(corner_q1[i][8*ch+:8])) * longint'(blend_weight_q1[i]);
      end
      query_sum_d[ch] = sum;
      rounded = (sum + 2048) >>> 12;
      if (rounded > 127 || rounded < -128) begin
        clamped_d = 1'b1;
      end
      rounded = (rounded > 127) ? 127 : (rounded < -128) ? -128 : rounded;
      reduced_d[8*ch+:8] = 8'(rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_open_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      query_open_q <= 1'b0;
    end else if (in_valid_q1 && attn_q1) begin
      query_open_q <= !last_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q1 && attn_q1) begin
      query_sum_q <= query_sum_d;
      reduced_q   <= reduced_d;
    end
  end

  // last points in, less reduced samples out
  assign out_attn = interp_mac_valid_o && interp_mac_o.tag.attn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reduced_balance_q <= 0;
    end else if (cmd_all_clear_i) begin
      reduced_balance_q <= 0;
    end else begin
      reduced_balance_q <= reduced_balance_q + int'(in_last) - int'(out_attn);
    end
  end

  // replay words written since the last replay read began a new pass pair
  always_comb begin
    written_now = written_q;
    if (replay_wr_en_d2 && reading_q) begin
      written_now = '0;
    end
    if (replay_wr_en_d2) begin
      written_now[replay_wr_addr_d2] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      reading_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      written_q <= '0;
      reading_q <= 1'b0;
    end else begin
      written_q <= written_now;
      reading_q <= replay_rd_en_d1 || (reading_q && !replay_wr_en_d2);
    end
  end

  // shadow of the replay RAM and the word each read must return
  always_ff @(posedge clk_i) begin
    if (replay_wr_en_d2) begin
      shadow_q[replay_wr_addr_d2] <= sample_d2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_check_q <= 1'b0;
    end else begin
      replay_check_q <= replay_rd_en_d1 && !cmd_all_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_rd_en_d1) begin
      if (replay_wr_en_d2 && replay_wr_addr_d2 == replay_rd_addr_d1) begin
        replay_expected_q <= sample_d2;
      end else begin
        replay_expected_q <= shadow_q[replay_rd_addr_d1];
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_valid_known :
  assert property (!$isunknown({cmd_all_clear_i, gather_interp_valid_i, interp_mac_valid_o}));

  a_tag_known :
  assert property (gather_interp_valid_i |-> !$isunknown(
      {gather_interp_i.tag, gather_interp_i.int4}
  ));

  // replay steps carry only their tags
  a_input_known :
  assert property (gather_interp_valid_i && !gather_interp_i.tag.replay |-> !$isunknown(
      {
        gather_interp_i.corner_valid,
        gather_interp_i.frac_y,
        gather_interp_i.frac_x,
        gather_interp_i.mask_en,
        gather_interp_i.integer_pos,
        gather_interp_i.pad
      }
  ));

  a_output_known :
  assert property (interp_mac_valid_o |-> !$isunknown(interp_mac_o));

  // fixed latency, tag carried along, nothing out for a stage_low step
  a_latency :
  assert property (!clear_recent |-> interp_mac_valid_o == $past(
      gather_interp_valid_i && !gather_interp_i.tag.stage_low
      && !(gather_interp_i.tag.attn && !gather_interp_i.tag.point_last),
      Latency
  ));

  a_tag_carried :
  assert property (interp_mac_valid_o |-> interp_mac_o.tag == $past(gather_interp_i.tag, Latency));

  a_int4_carried :
  assert property (interp_mac_valid_o |-> interp_mac_o.int4 == $past(
      gather_interp_i.int4 || (gather_interp_i.tag.acc_map_low && !gather_interp_i.tag.stage_low
      && !gather_interp_i.tag.attn),
      Latency
  ));

  // Integer samples come from agen with both fractions zero.
  a_integer_fractions :
  assert property (gather_interp_valid_i && !gather_interp_i.tag.replay
      && gather_interp_i.integer_pos
      |-> gather_interp_i.frac_x == '0 && gather_interp_i.frac_y == '0);

  // The weight fields of a step are taken in the cycle before its corner words.
  a_fractions_at_pop :
  assert property (gather_interp_valid_i && !gather_interp_i.tag.replay |-> frac_valid_q
      && frac_q.frac_y == gather_interp_i.frac_y && frac_q.frac_x == gather_interp_i.frac_x
      && frac_q.corner_valid == gather_interp_i.corner_valid
      && frac_q.mask_en == gather_interp_i.mask_en
      && (!frac_q.mask_en || frac_q.mask == gather_interp_i.mask));

  for (genvar i = 0; i < Corners; i++) begin : g_weight
    a_weight_value :
    assert property (in_valid_q1 && blend_q1 |-> blend_weight_q1[i] == weight_expected_q1[i]);
  end

  // pad samples fill every channel
  a_pad_value :
  assert property (interp_mac_valid_o && $past(
      gather_interp_i.pad && !gather_interp_i.tag.replay && !gather_interp_i.tag.acc_map_low,
      Latency
  ) |-> interp_mac_o.data[ActWordW-1:0] == {ChanPerGroup{$past(
      gather_interp_i.pad_value, Latency
  )}});

  // an out-of-image corner adds nothing to the blend
  for (genvar i = 0; i < Corners; i++) begin : g_corner
    a_outside_corner_zero :
    assert property (in_valid_q1 && blend_q1 && !corner_valid_q1[i]
        |-> blend_weight_q1[i] == '0 && corner_q1[i] == '0);
  end

  // The blend has no clamp, which holds while the weights sum to at most one.
  a_weight_sum :
  assert property (in_valid_q1 && blend_q1 |-> 32'(blend_weight_q1[0]) + 32'(blend_weight_q1[1])
      + 32'(blend_weight_q1[2]) + 32'(blend_weight_q1[3]) <= 32'd4096);

  // An attention point is always blended and scaled by its weight in the mask field, and so is
  // an ROI sample, whose weight is 256 / s^2 or, for s = 1, none.
  a_attn_blended :
  assert property (in_attn |-> (gather_interp_i.mask_en || gather_interp_i.tag.roi)
      && !(gather_interp_i.integer_pos && !gather_interp_i.mask_en) && !gather_interp_i.pad
      && !gather_interp_i.int4 && !gather_interp_i.tag.stage_low && !gather_interp_i.tag.replay
      && !gather_interp_i.tag.replay_write);

  // the points of a query arrive together, on one pixel, at most sixteen of them
  a_query_closed :
  assert property (gather_interp_valid_i && in_open_q |-> gather_interp_i.tag.attn);

  a_query_one_pixel :
  assert property (in_attn && in_open_q |-> gather_interp_i.tag.pixel == in_pixel_q
      && gather_interp_i.tag.c_buffer == in_c_buffer_q);

  a_query_points_max :
  assert property (in_attn && in_open_q |-> in_points_q != '0);

  // each query or bin has the point count that its steps carry
  a_query_point_count :
  assert property (in_attn |-> (in_points_q <= gather_interp_i.tag.query_last_point)
      && (gather_interp_i.tag.point_last == (in_points_q == gather_interp_i.tag.query_last_point)));

  c_roi_one_step_bin :
  cover property (in_last && gather_interp_i.tag.roi && !in_open_q);

  c_roi_full_bin :
  cover property (in_last && gather_interp_i.tag.roi && (in_points_q == PointCountW'(15)));

  c_roi_unweighted :
  cover property (in_last && gather_interp_i.tag.roi && !gather_interp_i.mask_en);

  // exactly one reduced sample per query and channel group
  a_reduced_one_per_query :
  assert property (!clear_recent |-> out_attn == $past(in_last, Latency));

  a_reduced_balance :
  assert property (reduced_balance_q <= Latency && (!out_attn || reduced_balance_q != 0));

  a_reduced_value :
  assert property (out_attn |-> interp_mac_o.data == {{ActWordW{1'b0}}, reduced_q}
      && !interp_mac_o.int4 && interp_mac_o.tag.point_last);

  c_attn_integer :
  cover property (in_attn && gather_interp_i.integer_pos);

  c_attn_outside :
  cover property (in_attn && gather_interp_i.corner_valid == '0);

  c_attn_outside_last :
  cover property (in_last && gather_interp_i.corner_valid == '0);

  c_attn_one_point :
  cover property (in_last && !in_open_q);

  c_attn_points_max :
  cover property (in_last && in_open_q && in_points_q == PointCountW'(AttnPointsMax - 1));

  c_attn_bubble_in_query :
  cover property (!gather_interp_valid_i && in_open_q);

  c_attn_clamped :
  cover property (in_valid_q1 && attn_q1 && last_q1 && clamped_d);

  // INT4 staging: a stage_low step is followed by the odd step of the same pixel
  a_stage_partner :
  assert property (gather_interp_valid_i && low_pending_q
      |-> in_partner && gather_interp_i.tag.pixel == low_pixel_q
      && gather_interp_i.tag.replay == low_replay_q);

  a_partner_staged :
  assert property (in_partner |-> low_pending_q);

  a_stage_low_quiet :
  assert property (in_stage_low |-> !gather_interp_i.tag.pass_start);

  // replay reads return a word written in this pass pair
  a_replay_not_written :
  assert property (gather_interp_valid_i && gather_interp_i.tag.replay
      |-> !gather_interp_i.tag.replay_write);

  a_replay_written :
  assert property (replay_rd_en_d1 |-> written_now[replay_rd_addr_d1]);

  a_replay_data :
  assert property (replay_check_q && valid_q1 |-> sample_d2 == replay_expected_q);

  c_replay_forward :
  cover property (replay_rd_en_d1 && replay_wr_en_d2 && replay_wr_addr_d2 == replay_rd_addr_d1);

  c_staged_out :
  cover property (interp_mac_valid_o && $past(in_partner, Latency));

  // A replay read served by the far register. Only one-pixel INT4 and two-pixel INT8 passes of a
  // pair reach it at the top level, and c_replay_forward is reached by the unit testbench only.
  c_replay_forward_far :
  cover property (replay_rd_en_d1 && $past(replay_wr_en_d2 && !cmd_all_clear_i)
      && ($past(replay_wr_addr_d2) == replay_rd_addr_d1));

endmodule
