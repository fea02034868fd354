module kb_interp
  import kb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         cmd_all_clear_i,
    input  logic         gather_interp_valid_i,
    input  kb_blend_in_t gather_interp_i,
    output logic         interp_mac_valid_o,
    output kb_act_vec_t  interp_mac_o
);

  localparam int unsigned Corners = 4;
  localparam int unsigned WeightW = 2 * FracW + 1;
  localparam int unsigned MaskW = 9;
  localparam int unsigned ScaledW = WeightW + MaskW;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ProductW = ByteW + WeightW + 1;
  localparam int unsigned BlendW = ProductW + 2;
  localparam int unsigned BlendShift = 2 * FracW;
  localparam logic [FracW:0] FracOne = 7'd64;
  localparam logic [MaskW-1:0] MaskOne = 9'd256;
  localparam logic [ScaledW-1:0] MaskRound = ScaledW'(128);
  localparam logic signed [BlendW-1:0] BlendRound = BlendW'(2048);
  localparam logic signed [BlendW-1:0] OutMax = BlendW'(127);
  localparam logic signed [BlendW-1:0] OutMin = -BlendW'(128);

  typedef enum logic [1:0] {
    ModeBlend,
    ModeBypass,
    ModePad
  } mode_e;

  typedef struct packed {
    kb_step_tag_t tag;
    logic         int4;
    mode_e        mode;
    logic [7:0]   pad_value;
  } ctrl_t;

  // stage 1 inputs
  logic        [       FracW:0] frac_x_inv;
  logic        [       FracW:0] frac_y_inv;
  logic        [     MaskW-1:0] mask_scale;
  logic        [   WeightW-1:0] frac_x_ext;
  logic        [   WeightW-1:0] frac_y_ext;
  logic        [   WeightW-1:0] frac_x_inv_ext;
  logic        [   WeightW-1:0] frac_y_inv_ext;
  logic        [   WeightW-1:0] corner_weight_d1[Corners];
  logic        [   ScaledW-1:0] corner_scaled   [Corners];
  logic        [   WeightW-1:0] blend_weight_d1 [Corners];
  logic        [   Corners-1:0] corner_keep;
  logic        [  ActWordW-1:0] corner_d1       [Corners];
  logic                         bypass_d1;
  ctrl_t                        ctrl_d1;

  // stage 1 registers
  logic                         valid_q1;
  ctrl_t                        ctrl_q1;
  logic        [   WeightW-1:0] blend_weight_q1 [Corners];
  logic        [  ActWordW-1:0] corner_q1       [Corners];

  // stage 2
  logic        [  ActWordW-1:0] blend_d2;
  logic        [2*ActWordW-1:0] data_d2;
  logic        [2*ActWordW-1:0] pad_word_d2;
  logic                         valid_q2;
  kb_act_vec_t                  vec_q2;

  // corner weights, shared by all channels
  assign frac_x_inv = FracOne - {1'b0, gather_interp_i.frac_x};
  assign frac_y_inv = FracOne - {1'b0, gather_interp_i.frac_y};
  assign mask_scale = gather_interp_i.mask_en ? {1'b0, gather_interp_i.mask} : MaskOne;

  assign frac_x_ext = WeightW'(gather_interp_i.frac_x);
  assign frac_y_ext = WeightW'(gather_interp_i.frac_y);
  assign frac_x_inv_ext = WeightW'(frac_x_inv);
  assign frac_y_inv_ext = WeightW'(frac_y_inv);

  assign corner_weight_d1[0] = frac_x_inv_ext * frac_y_inv_ext;
  assign corner_weight_d1[1] = frac_x_ext * frac_y_inv_ext;
  assign corner_weight_d1[2] = frac_x_inv_ext * frac_y_ext;
  assign corner_weight_d1[3] = frac_x_ext * frac_y_ext;

  for (genvar i = 0; i < Corners; i++) begin : g_weight
    assign corner_scaled[i] = ScaledW'(corner_weight_d1[i]) * ScaledW'(mask_scale) + MaskRound;
    assign blend_weight_d1[i] = gather_interp_i.corner_valid[i] ? corner_scaled[i][8+:WeightW] : '0;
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

  always_comb begin
    ctrl_d1.tag = gather_interp_i.tag;
    ctrl_d1.int4 = gather_interp_i.int4;
    ctrl_d1.pad_value = gather_interp_i.pad_value;
    if (gather_interp_i.pad) begin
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
    if (gather_interp_valid_i && !gather_interp_i.pad) begin
      corner_q1 <= corner_d1;
    end
  end

  // blend, one channel per byte
  always_comb begin
    logic signed [ProductW-1:0] sample;
    logic signed [ProductW-1:0] weight;
    logic signed [  BlendW-1:0] sum;
    logic signed [  BlendW-1:0] rounded;
    for (int ch = 0; ch < ChanPerGroup; ch++) begin
      sum = '0;
      for (int i = 0; i < Corners; i++) begin
        sample = ProductW'(signed'(corner_q1[i][ByteW*ch+:ByteW]));
        weight = ProductW'(blend_weight_q1[i]);
        sum = sum + BlendW'(sample * weight);
      end
      rounded = (sum + BlendRound) >>> BlendShift;
      if (rounded > OutMax) begin
        blend_d2[ByteW*ch+:ByteW] = OutMax[ByteW-1:0];
      end else if (rounded < OutMin) begin
        blend_d2[ByteW*ch+:ByteW] = OutMin[ByteW-1:0];
      end else begin
        blend_d2[ByteW*ch+:ByteW] = rounded[ByteW-1:0];
      end
    end
  end

  // output select
  assign pad_word_d2 = {
    {ChanPerGroup{ctrl_q1.int4 ? ctrl_q1.pad_value : 8'd0}}, {ChanPerGroup{ctrl_q1.pad_value}}
  };

  always_comb begin
    unique case (ctrl_q1.mode)
      ModePad: data_d2 = pad_word_d2;
      ModeBypass: data_d2 = {ctrl_q1.int4 ? corner_q1[1] : '0, corner_q1[0]};
      default: data_d2 = {{ActWordW{1'b0}}, blend_d2};
    endcase
  end

  // stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q1) begin
      vec_q2.tag  <= ctrl_q1.tag;
      vec_q2.int4 <= ctrl_q1.int4;
      vec_q2.data <= data_d2;
    end
  end

  assign interp_mac_valid_o = valid_q2;
  assign interp_mac_o = vec_q2;

endmodule
