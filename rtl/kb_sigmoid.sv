module kb_sigmoid (
    input  logic signed [15:0] value_i,
    output logic        [ 7:0] mask_o
);

  localparam int unsigned Segments = 64;
  localparam int unsigned SegmentW = 6;
  localparam int unsigned StepW = 4;
  localparam int unsigned SlopeW = 5;

  // knots K[0] to K[64] of the specification's table, hand-copied
  localparam logic [7:0] Knots[Segments+1] = '{
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd0,
      8'd1,
      8'd1,
      8'd1,
      8'd1,
      8'd2,
      8'd2,
      8'd3,
      8'd4,
      8'd5,
      8'd6,
      8'd8,
      8'd10,
      8'd12,
      8'd15,
      8'd19,
      8'd24,
      8'd31,
      8'd38,
      8'd47,
      8'd57,
      8'd69,
      8'd82,
      8'd97,
      8'd112,
      8'd128,
      8'd144,
      8'd159,
      8'd174,
      8'd187,
      8'd199,
      8'd209,
      8'd218,
      8'd225,
      8'd232,
      8'd237,
      8'd241,
      8'd244,
      8'd246,
      8'd248,
      8'd250,
      8'd251,
      8'd252,
      8'd253,
      8'd254,
      8'd254,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255
  };

  logic                  below;
  logic                  above;
  logic [  SegmentW-1:0] segment;
  logic [     StepW-1:0] step;
  logic [           7:0] knot;
  logic [    SlopeW-1:0] slope;
  logic [SlopeW+StepW:0] rise;

  // range -512 to 511, segment (x + 512) >> 4
  assign below = value_i[15] && !(&value_i[14:9]);
  assign above = !value_i[15] && (|value_i[14:9]);
  assign segment = {!value_i[9], value_i[8:4]};
  assign step = value_i[3:0];

  always_comb begin
    knot  = '0;
    slope = '0;
    for (int s = 0; s < Segments; s++) begin
      if (segment == SegmentW'(s)) begin
        knot  = Knots[s];
        slope = SlopeW'(Knots[s+1] - Knots[s]);
      end
    end
  end

  assign rise = (SlopeW + StepW + 1)'(slope * step) + (SlopeW + StepW + 1)'(8);

  always_comb begin
    if (below) begin
      mask_o = 8'd0;
    end else if (above) begin
      mask_o = 8'd255;
    end else begin
      mask_o = knot + 8'(rise >> StepW);
    end
  end

endmodule
