module kb_interp_reduce
  import kb_pkg::*;
#(
    parameter int unsigned SumW = 24
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              cmd_all_clear_i,
    input  logic                              blend_reduce_point_valid_i,
    input  logic                              blend_reduce_point_last_i,
    input  logic [ChanPerGroup-1:0][SumW-1:0] blend_reduce_sum_i,
    input  logic [ChanPerGroup-1:0][SumW-1:0] blend_reduce_partial_i,
    output logic                              reduce_blend_store_o,
    output logic [ChanPerGroup-1:0][SumW-1:0] reduce_blend_addend_o,
    output logic [    ActWordW-1:0]           reduce_blend_sample_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned RoundShift = 2 * FracW;
  localparam int unsigned HighW = SumW - RoundShift - ByteW + 1;
  localparam logic [SumW-1:0] RoundHalf = SumW'(1) << (RoundShift - 1);
  localparam logic [ByteW-1:0] ByteMax = 8'h7f;
  localparam logic [ByteW-1:0] ByteMin = 8'h80;

  logic open_q;

  // A query stays open from its first point to its last. The first point adds the rounding
  // constant in place of a partial sum, so the sum leaves the last point already rounded.
  assign reduce_blend_store_o = blend_reduce_point_valid_i && !blend_reduce_point_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      open_q <= 1'b0;
    end else if (blend_reduce_point_valid_i) begin
      open_q <= !blend_reduce_point_last_i;
    end
  end

  for (genvar ch = 0; ch < ChanPerGroup; ch++) begin : g_channel
    logic [HighW-1:0] high;
    logic             in_range;

    assign reduce_blend_addend_o[ch] = open_q ? blend_reduce_partial_i[ch] : RoundHalf;

    // shift and clamp to INT8
    assign high = blend_reduce_sum_i[ch][SumW-1-:HighW];
    assign in_range = (&high) || !(|high);

    always_comb begin
      if (in_range) begin
        reduce_blend_sample_o[ByteW*ch+:ByteW] = blend_reduce_sum_i[ch][RoundShift+:ByteW];
      end else if (high[HighW-1]) begin
        reduce_blend_sample_o[ByteW*ch+:ByteW] = ByteMin;
      end else begin
        reduce_blend_sample_o[ByteW*ch+:ByteW] = ByteMax;
      end
    end
  end

endmodule
