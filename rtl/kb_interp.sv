module kb_interp
  import kb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           cmd_all_clear_i,
    input  logic           gather_interp_frac_valid_i,
    input  kb_blend_frac_t gather_interp_frac_i,
    input  logic           gather_interp_valid_i,
    input  kb_blend_in_t   gather_interp_i,
    output logic           interp_mac_valid_o,
    output kb_act_vec_t    interp_mac_o
);

  localparam int unsigned Corners = 4;
  localparam int unsigned FactorW = FracW + 1;
  localparam int unsigned WeightW = 2 * FracW + 1;
  localparam int unsigned MaskW = 9;
  localparam int unsigned ScaledW = WeightW + MaskW;
  localparam int unsigned MaskShift = 8;
  localparam int unsigned ByteW = 8;
  localparam int unsigned BlendShift = 2 * FracW;
  localparam int unsigned BlendW = BlendShift + ByteW;
  localparam int unsigned SumW = BlendW + $clog2(AttnPointsMax);
  localparam logic [FactorW-1:0] FracOne = FactorW'(64);
  localparam logic [MaskW-1:0] MaskOne = 9'd256;
  localparam logic [ScaledW-1:0] MaskRound = ScaledW'(128);

  // replay RAM, one pass of two 16-channel samples per pixel
  localparam int unsigned ReplayWords = 2 * TilePixels;
  localparam int unsigned ReplayAddrW = PixelW + 1;

  typedef enum logic [1:0] {
    ModeBlend,
    ModeBypass,
    ModePad,
    ModeReplay
  } mode_e;

  typedef struct packed {
    kb_step_tag_t tag;
    logic         int4;
    logic         half;
    logic         forward_near;
    logic         forward_far;
    mode_e        mode;
    logic [7:0]   pad_value;
  } ctrl_t;

  typedef logic [Corners-1:0][WeightW-1:0] weights_t;
  typedef logic [Corners-1:0][ActWordW-1:0] corners_t;
  typedef logic [ChanPerGroup-1:0][SumW-1:0] sums_t;

  // stage 0, a cycle ahead of the corner words
  logic         [    FactorW-1:0] near_x_d0;
  logic         [    FactorW-1:0] far_x_d0;
  logic         [    FactorW-1:0] near_y_d0;
  logic         [    FactorW-1:0] far_y_d0;
  weights_t                       corner_weight_d0;
  weights_t                       corner_weight_q0;
  logic         [      MaskW-1:0] mask_scale_d0;
  logic         [      MaskW-1:0] mask_scale_q0;

  // stage 1 inputs
  logic         [    ScaledW-1:0] corner_scaled_d1  [Corners];
  weights_t                       blend_weight_d1;
  logic         [    Corners-1:0] corner_keep;
  corners_t                       corner_d1;
  logic                           bypass_d1;
  logic                           half_d1;
  logic                           replay_rd_en_d1;
  logic         [ReplayAddrW-1:0] replay_rd_addr_d1;
  logic                           replay_far_d1;
  ctrl_t                          ctrl_d1;

  // stage 1 registers
  logic                           valid_q1;
  ctrl_t                          ctrl_q1;
  weights_t                       blend_weight_q1;
  corners_t                       corner_q1;
  logic         [   ActWordW-1:0] replay_rd_data_q1;
  logic         [   ActWordW-1:0] replay_far_q1;

  // stage 2
  sums_t                          blend_sum_d2;
  sums_t                          blend_addend_d2;
  logic         [   ActWordW-1:0] blend_d2;
  logic                           point_valid_d2;
  logic                           bubble_d2;
  logic                           partial_store_d2;
  sums_t                          partial_q;
  logic         [   ActWordW-1:0] replay_word_d2;
  logic         [   ActWordW-1:0] sample_d2;
  logic         [   ActWordW-1:0] upper_d2;
  logic                           replay_wr_en_d2;
  logic         [ReplayAddrW-1:0] replay_wr_addr_d2;
  logic                           lower_en_d2;
  logic                           upper_en_d2;

  // stage 2 registers
  logic                           valid_q2;
  kb_step_tag_t                   tag_q2;
  logic                           int4_q2;
  logic         [   ActWordW-1:0] lower_q2;
  logic         [   ActWordW-1:0] upper_q2;
  logic                           half_q2;
  logic                           replay_wr_en_q2;

  // replay RAM write, one cycle after stage 2
  logic         [ReplayAddrW-1:0] replay_wr_addr_d3;
  logic         [   ActWordW-1:0] replay_wr_data_d3;

  // corner products, shared by all channels
  // The weight fields arrive a cycle before the corner words, so the products
  // and the mask are registered then and the mask scaling starts from flops.
  assign far_x_d0  = FactorW'(gather_interp_frac_i.frac_x);
  assign far_y_d0  = FactorW'(gather_interp_frac_i.frac_y);
  assign near_x_d0 = FracOne - far_x_d0;
  assign near_y_d0 = FracOne - far_y_d0;

  always_comb begin
    corner_weight_d0[0] = WeightW'(near_x_d0) * WeightW'(near_y_d0);
    corner_weight_d0[1] = WeightW'(far_x_d0) * WeightW'(near_y_d0);
    corner_weight_d0[2] = WeightW'(near_x_d0) * WeightW'(far_y_d0);
    corner_weight_d0[3] = WeightW'(far_x_d0) * WeightW'(far_y_d0);
    for (int i = 0; i < Corners; i++) begin
      if (!gather_interp_frac_i.corner_valid[i]) begin
        corner_weight_d0[i] = '0;
      end
    end
  end

  assign mask_scale_d0 = gather_interp_frac_i.mask_en ? {1'b0, gather_interp_frac_i.mask} : MaskOne;

  always_ff @(posedge clk_i) begin
    if (gather_interp_frac_valid_i) begin
      corner_weight_q0 <= corner_weight_d0;
      mask_scale_q0 <= mask_scale_d0;
    end
  end

  // mask scaling and rounding
  for (genvar i = 0; i < Corners; i++) begin : g_weight
    assign corner_scaled_d1[i] =
        ScaledW'(corner_weight_q0[i]) * ScaledW'(mask_scale_q0) + MaskRound;
    assign blend_weight_d1[i] = corner_scaled_d1[i][MaskShift+:WeightW];
  end

  // Out-of-image corners are zeroed as well as their weights, because the scratchpad
  // leaves unread lanes undefined.
  assign bypass_d1 = gather_interp_i.integer_pos && !gather_interp_i.mask_en;
  assign corner_keep[0] = gather_interp_i.corner_valid[0];
  assign corner_keep[1] = gather_interp_i.corner_valid[1];
  assign corner_keep[2] = gather_interp_i.corner_valid[2] && !bypass_d1;
  assign corner_keep[3] = gather_interp_i.corner_valid[3] && !bypass_d1;

  for (genvar i = 0; i < Corners; i++) begin : g_corner
    assign corner_d1[i] = corner_keep[i] ? gather_interp_i.corner[i] : '0;
  end

  // The odd-group step of a deformable INT4 pixel completes the vector that its
  // stage_low step began.
  assign half_d1 = gather_interp_i.tag.acc_map_low && !gather_interp_i.tag.stage_low
      && !gather_interp_i.tag.attn;

  // The RAM is written from the stage-2 registers, a cycle after the blend, to keep the
  // macro's setup off the blend path. A replay read that overtakes the write of its word
  // (one- and two-pixel passes) takes the word from stage 2 or from the far register.
  assign replay_rd_en_d1 = gather_interp_valid_i && gather_interp_i.tag.replay;
  assign replay_rd_addr_d1 = {gather_interp_i.tag.pixel, half_d1};
  assign replay_far_d1 = replay_wr_en_q2 && (replay_wr_addr_d3 == replay_rd_addr_d1);

  always_comb begin
    ctrl_d1.tag = gather_interp_i.tag;
    ctrl_d1.int4 = gather_interp_i.int4;
    ctrl_d1.half = half_d1;
    ctrl_d1.forward_near = replay_wr_en_d2 && (replay_wr_addr_d2 == replay_rd_addr_d1);
    ctrl_d1.forward_far = replay_far_d1;
    ctrl_d1.pad_value = gather_interp_i.pad_value;
    if (gather_interp_i.tag.replay) begin
      ctrl_d1.mode = ModeReplay;
    end else if (gather_interp_i.pad) begin
      ctrl_d1.mode = ModePad;
    end else if (bypass_d1) begin
      ctrl_d1.mode = ModeBypass;
    end else begin
      ctrl_d1.mode = ModeBlend;
    end
  end

  // stage 1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= gather_interp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_interp_valid_i) begin
      ctrl_q1 <= ctrl_d1;
      blend_weight_q1 <= blend_weight_d1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_interp_valid_i && !gather_interp_i.pad && !gather_interp_i.tag.replay) begin
      corner_q1 <= corner_d1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_rd_en_d1 && replay_far_d1) begin
      replay_far_q1 <= replay_wr_data_d3;
    end else if (partial_store_d2) begin
      for (int ch = 0; ch < ChanPerGroup; ch++) begin
        replay_far_q1[ByteW*ch+:ByteW] <= blend_sum_d2[ch][2*ByteW+:ByteW];
      end
    end
  end

  // The fifth addend of the blend is the rounding constant, or the partial sum of an
  // attention query, which already holds it.
  always_comb begin
    logic signed [SumW-1:0] product[Corners];
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      for (int i = 0; i < Corners; i++) begin
        product[i] = SumW'(signed'(corner_q1[i][ByteW*ch+:ByteW])) * SumW'(blend_weight_q1[i]);
      end
      blend_sum_d2[ch] = product[0] + product[1] + product[2] + product[3] + blend_addend_d2[ch];
    end
  end

  // attention points of a query summed before the one rounding
  assign point_valid_d2 = valid_q1 && ctrl_q1.tag.attn;

  kb_interp_reduce #(
      .SumW(SumW)
  ) u_reduce (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_all_clear_i           (cmd_all_clear_i),
      .blend_reduce_point_valid_i(point_valid_d2),
      .blend_reduce_point_last_i (ctrl_q1.tag.point_last),
      .blend_reduce_sum_i        (blend_sum_d2),
      .blend_reduce_partial_i    (partial_q),
      .reduce_blend_store_o      (partial_store_d2),
      .reduce_blend_addend_o     (blend_addend_d2),
      .reduce_blend_sample_o     (blend_d2)
  );

  // An open query keeps its partial sums in registers that attention layers leave idle, to
  // save 384 flops: bits 7:0 of each channel in the low half of the stage-2 register, 15:8 in
  // its high half and 23:16 in the far replay register. No output is valid meanwhile.
  always_comb begin
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      partial_q[ch] = {
        replay_far_q1[ByteW*ch+:ByteW], upper_q2[ByteW*ch+:ByteW], lower_q2[ByteW*ch+:ByteW]
      };
    end
  end

  // A near word is still in the half of the stage-2 register that matches its address.
  always_comb begin
    if (ctrl_q1.forward_near) begin
      replay_word_d2 = ctrl_q1.half ? upper_q2 : lower_q2;
    end else if (ctrl_q1.forward_far) begin
      replay_word_d2 = replay_far_q1;
    end else begin
      replay_word_d2 = replay_rd_data_q1;
    end
  end

  // 16-channel sample of the step
  always_comb begin
    unique case (ctrl_q1.mode)
      ModePad: sample_d2 = {ChanPerGroup{ctrl_q1.pad_value}};
      ModeBypass: sample_d2 = corner_q1[0];
      ModeReplay: sample_d2 = replay_word_d2;
      default: sample_d2 = blend_d2;
    endcase
  end

  // second channel group of a standard INT4 step
  always_comb begin
    upper_d2 = '0;
    if (ctrl_q1.half) begin
      upper_d2 = sample_d2;
    end else if (ctrl_q1.int4 && ctrl_q1.mode == ModePad) begin
      upper_d2 = {ChanPerGroup{ctrl_q1.pad_value}};
    end else if (ctrl_q1.int4 && ctrl_q1.mode == ModeBypass) begin
      upper_d2 = corner_q1[1];
    end
  end

  // live sample kept for the replay pass
  assign replay_wr_en_d2 = valid_q1 && ctrl_q1.tag.replay_write;
  assign replay_wr_addr_d2 = {ctrl_q1.tag.pixel, ctrl_q1.half};

  // A stage_low step fills only the low half and sends nothing, so the low half holds
  // its sample until the partner step fills the high half. An attention point before the
  // last of its query leaves as a bubble.
  assign bubble_d2 = ctrl_q1.tag.attn && !ctrl_q1.tag.point_last;
  assign lower_en_d2 = valid_q1 && !ctrl_q1.half && !bubble_d2;
  assign upper_en_d2 = valid_q1 && !ctrl_q1.tag.stage_low && !bubble_d2;

  // stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
      replay_wr_en_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q2 <= 1'b0;
      replay_wr_en_q2 <= 1'b0;
    end else begin
      valid_q2 <= upper_en_d2;
      replay_wr_en_q2 <= replay_wr_en_d2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lower_en_d2) begin
      lower_q2 <= sample_d2;
    end else if (partial_store_d2) begin
      for (int ch = 0; ch < ChanPerGroup; ch++) begin
        lower_q2[ByteW*ch+:ByteW] <= blend_sum_d2[ch][0+:ByteW];
      end
    end
  end

  // A stage_low step loads the tag as well, for the address of its replay write. Its
  // partner names the same pixel.
  always_ff @(posedge clk_i) begin
    if (valid_q1) begin
      tag_q2  <= ctrl_q1.tag;
      half_q2 <= ctrl_q1.half;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upper_en_d2) begin
      int4_q2 <= ctrl_q1.int4 || ctrl_q1.half;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upper_en_d2) begin
      upper_q2 <= upper_d2;
    end else if (partial_store_d2) begin
      for (int ch = 0; ch < ChanPerGroup; ch++) begin
        upper_q2[ByteW*ch+:ByteW] <= blend_sum_d2[ch][ByteW+:ByteW];
      end
    end
  end

  // replay RAM
  assign replay_wr_addr_d3 = {tag_q2.pixel, half_q2};
  assign replay_wr_data_d3 = half_q2 ? upper_q2 : lower_q2;

  kb_ram_1r1w #(
      .Depth(ReplayWords),
      .Width(ActWordW)
  ) u_replay_ram (
      .clk_i    (clk_i),
      .rd_en_i  (replay_rd_en_d1),
      .rd_addr_i(replay_rd_addr_d1),
      .rd_data_o(replay_rd_data_q1),
      .wr_en_i  (replay_wr_en_q2),
      .wr_addr_i(replay_wr_addr_d3),
      .wr_data_i(replay_wr_data_d3)
  );

  assign interp_mac_valid_o = valid_q2;
  assign interp_mac_o.tag   = tag_q2;
  assign interp_mac_o.int4  = int4_q2;
  assign interp_mac_o.data  = {upper_q2, lower_q2};

  // the weight fields of stage 1 are taken a cycle earlier from the gather buffer
  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  assign unused_signals = ^{gather_interp_i.frac_x, gather_interp_i.frac_y, gather_interp_i.mask};
  // verilator lint_on UNUSEDSIGNAL

endmodule
