module kb_cmd_tile
  import kb_pkg::*;
  import kb_cmd_pkg::*;
#(
    localparam int unsigned CoordW = 16
) (
    input  logic                           clk_i,
    input  logic                           start_i,
    // the tile reads only the geometry fields of the layer
    // verilator lint_off UNUSEDSIGNAL
    input  kb_layer_t                      start_layer_i,
    input  kb_layer_t                      layer_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           size_i,
    input  logic                           reach_i,
    input  logic                           window_i,
    input  logic                           base_i,
    input  logic                           unit_i,
    input  logic                           next_i,
    // verilator lint_off UNUSEDSIGNAL
    input  kb_tile_resume_t                resume_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           skip_row_i,
    input  logic                           skip_base_i,
    input  logic                           skip_col_i,
    input  logic                           skip_high_i,
    output logic                           row_behind_o,
    output logic                           col_behind_o,
    output kb_tile_resume_t                position_o,
    output logic            [         7:0] tile_w_o,
    output logic            [         7:0] tile_h_o,
    output logic                           last_x_o,
    output logic                           last_y_o,
    output logic signed     [  CoordW-1:0] origin_x_o,
    output logic signed     [  CoordW-1:0] origin_y_o,
    output logic signed     [  CoordW-1:0] window_x_o,
    output logic signed     [  CoordW-1:0] window_y_o,
    output logic            [        15:0] cols_o,
    output logic            [        15:0] rows_o,
    output logic            [AxiAddrW-1:0] in_base_o,
    output logic            [AxiAddrW-1:0] out_base_o,
    output logic            [AxiAddrW-1:0] ofs_base_o
);

  localparam int unsigned LowW = AxiAddrW / 2;
  localparam int unsigned HighW = AxiAddrW - LowW;

  typedef logic signed [CoordW-1:0] coord_t;

  typedef enum logic {
    StepAdd,
    StepSubtract
  } step_op_e;

  // Every 40-bit address step is split at bit LowW: the low half and its carry or borrow are
  // registered in one state, and the high half takes them in a later one.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LowW:0] step_low(input logic [AxiAddrW-1:0] value,
                                             input logic [AxiAddrW-1:0] step, input step_op_e op);
    if (op == StepSubtract) begin
      return {1'b0, value[LowW-1:0]} - {1'b0, step[LowW-1:0]};
    end
    return {1'b0, value[LowW-1:0]} + {1'b0, step[LowW-1:0]};
  endfunction

  function automatic logic [HighW-1:0] step_high(input logic [AxiAddrW-1:0] value,
                                                 input logic [AxiAddrW-1:0] step, input logic carry,
                                                 input step_op_e op);
    if (op == StepSubtract) begin
      return value[AxiAddrW-1:LowW] - step[AxiAddrW-1:LowW] - HighW'(carry);
    end
    return value[AxiAddrW-1:LowW] + step[AxiAddrW-1:LowW] + HighW'(carry);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic   [    DimW-1:0] ox0_q;
  logic   [    DimW-1:0] oy0_q;
  logic   [         7:0] tile_w_q;
  logic   [         7:0] tile_h_q;
  logic                  last_x_q;
  logic                  last_y_q;
  coord_t                origin_x_q;
  coord_t                origin_y_q;
  coord_t                reach_x_q;
  coord_t                reach_y_q;
  coord_t                corner_x_q;
  coord_t                corner_y_q;
  coord_t                window_x_q;
  coord_t                window_y_q;
  logic   [        15:0] cols_q;
  logic   [        15:0] rows_q;
  logic   [AxiAddrW-1:0] col_pad_q;
  logic   [AxiAddrW-1:0] row_pad_q;
  logic   [AxiAddrW-1:0] row_term_q;
  logic   [AxiAddrW-1:0] col_term_q;
  logic   [AxiAddrW-1:0] in_row_q;
  logic   [AxiAddrW-1:0] out_row_q;
  logic   [AxiAddrW-1:0] ofs_row_q;
  logic   [AxiAddrW-1:0] in_base_q;
  logic   [AxiAddrW-1:0] out_base_q;
  logic   [AxiAddrW-1:0] ofs_base_q;
  logic                  col_step_q;
  logic                  row_step_q;
  logic                  col_pad_borrow_q;
  logic                  row_pad_borrow_q;
  logic                  in_row_borrow_q;
  logic                  in_base_borrow_q;
  logic                  out_row_carry_q;
  logic                  ofs_row_carry_q;
  logic                  out_base_carry_q;
  logic                  ofs_base_carry_q;

  logic   [    DimW-1:0] target_x_q;
  logic   [    DimW-1:0] target_y_q;
  logic                  step_col;
  logic                  step_row;
  logic                  finish_step;

  logic   [    DimW-1:0] out_left_w;
  logic   [    DimW-1:0] out_left_h;
  coord_t                last_x;
  coord_t                last_y;
  coord_t                image_last_x;
  coord_t                image_last_y;

  // A skipped step takes the same adds as a step to the next tile, and its high halves
  // follow in the next cycle.
  assign step_col = (next_i && !last_x_q) || skip_col_i;
  assign step_row = (next_i && last_x_q) || skip_row_i;
  assign finish_step = size_i || skip_high_i;

  assign out_left_w = layer_i.out_w - ox0_q;
  assign out_left_h = layer_i.out_h - oy0_q;
  assign last_x = corner_x_q + reach_x_q;
  assign last_y = corner_y_q + reach_y_q;
  assign image_last_x = coord_t'(layer_i.in_w) - 1'b1;
  assign image_last_y = coord_t'(layer_i.in_h) - 1'b1;

  // Tile origin, kept as running sums so no stride is multiplied per tile. The padding
  // distances count down, so a new row reloads them from the layer instead of negating them.
  // The low halves step with the walker's next tile and the high halves in the size state,
  // and the sums are first read in the reach state.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ox0_q      <= '0;
      oy0_q      <= '0;
      origin_x_q <= -coord_t'(start_layer_i.pad_left);
      origin_y_q <= -coord_t'(start_layer_i.pad_top);
      col_pad_q  <= start_layer_i.pad_col_offset;
      row_pad_q  <= start_layer_i.pad_row_offset;
      out_row_q  <= start_layer_i.out_base;
      ofs_row_q  <= start_layer_i.ofs_base;
      col_step_q <= 1'b0;
      row_step_q <= 1'b0;
    end else if (step_col) begin
      ox0_q <= ox0_q + DimW'(layer_i.tile_w);
      origin_x_q <= origin_x_q + (coord_t'(layer_i.tile_w) <<< (layer_i.stride_w == 2'd2));
      {col_pad_borrow_q, col_pad_q[LowW-1:0]} <= step_low(
          col_pad_q, layer_i.tile_col_step, StepSubtract
      );
      col_step_q <= 1'b1;
      row_step_q <= 1'b0;
    end else if (step_row) begin
      ox0_q <= '0;
      oy0_q <= oy0_q + DimW'(layer_i.tile_h);
      origin_x_q <= -coord_t'(layer_i.pad_left);
      origin_y_q <= origin_y_q + (coord_t'(layer_i.tile_h) <<< (layer_i.stride_h == 2'd2));
      col_pad_q <= layer_i.pad_col_offset;
      {row_pad_borrow_q, row_pad_q[LowW-1:0]} <= step_low(
          row_pad_q, layer_i.tile_row_step, StepSubtract
      );
      {out_row_carry_q, out_row_q[LowW-1:0]} <= step_low(out_row_q, layer_i.out_row_step, StepAdd);
      {ofs_row_carry_q, ofs_row_q[LowW-1:0]} <= step_low(ofs_row_q, layer_i.ofs_row_step, StepAdd);
      col_step_q <= 1'b0;
      row_step_q <= 1'b1;
    end else if (finish_step && col_step_q) begin
      col_pad_q[AxiAddrW-1:LowW] <= step_high(
          col_pad_q, layer_i.tile_col_step, col_pad_borrow_q, StepSubtract
      );
      if (skip_high_i) begin
        col_step_q <= 1'b0;
      end
    end else if (finish_step && row_step_q) begin
      row_pad_q[AxiAddrW-1:LowW] <= step_high(
          row_pad_q, layer_i.tile_row_step, row_pad_borrow_q, StepSubtract
      );
      out_row_q[AxiAddrW-1:LowW] <= step_high(
          out_row_q, layer_i.out_row_step, out_row_carry_q, StepAdd
      );
      ofs_row_q[AxiAddrW-1:LowW] <= step_high(
          ofs_row_q, layer_i.ofs_row_step, ofs_row_carry_q, StepAdd
      );
      if (skip_high_i) begin
        row_step_q <= 1'b0;
      end
    end
  end

  // saved tile of a resumed layer
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      target_x_q <= resume_i.ox0;
      target_y_q <= resume_i.oy0;
    end
  end

  assign row_behind_o = (oy0_q < target_y_q);
  assign col_behind_o = (ox0_q < target_x_q);

  // tile size, clipped at the right and bottom edges
  always_ff @(posedge clk_i) begin
    if (size_i) begin
      last_x_q <= (out_left_w <= DimW'(layer_i.tile_w));
      last_y_q <= (out_left_h <= DimW'(layer_i.tile_h));
      tile_w_q <= (out_left_w <= DimW'(layer_i.tile_w)) ? out_left_w[7:0] : layer_i.tile_w;
      tile_h_q <= (out_left_h <= DimW'(layer_i.tile_h)) ? out_left_h[7:0] : layer_i.tile_h;
    end
  end

  // input window of the tile, widened by the margin of a deformable layer
  always_ff @(posedge clk_i) begin
    if (reach_i) begin
      reach_x_q <= ((coord_t'(tile_w_q) - 1'b1) <<< (layer_i.stride_w == 2'd2))
          + coord_t'(layer_i.reach_w);
      reach_y_q <= ((coord_t'(tile_h_q) - 1'b1) <<< (layer_i.stride_h == 2'd2))
          + coord_t'(layer_i.reach_h);
      corner_x_q <= origin_x_q - coord_t'(layer_i.margin);
      corner_y_q <= origin_y_q - coord_t'(layer_i.margin);
      window_x_q <= (origin_x_q < coord_t'(layer_i.margin)) ? '0
          : origin_x_q - coord_t'(layer_i.margin);
      window_y_q <= (origin_y_q < coord_t'(layer_i.margin)) ? '0
          : origin_y_q - coord_t'(layer_i.margin);
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_i) begin
      cols_q <= '0;
      rows_q <= '0;
      if ((last_x >= window_x_q) && (image_last_x >= window_x_q)) begin
        cols_q <= 16'(((last_x < image_last_x) ? last_x : image_last_x) - window_x_q + 1'b1);
      end
      if ((last_y >= window_y_q) && (image_last_y >= window_y_q)) begin
        rows_q <= 16'(((last_y < image_last_y) ? last_y : image_last_y) - window_y_q + 1'b1);
      end
    end
  end

  // Tile base addresses, one half-width step per cycle with every operand from a flop.
  // The output bases step along the row and restart from the row's base on its first tile,
  // once the row's own step is complete. The input base subtracts the row and then the
  // column padding distance, each taken as zero where the window corner lies outside the
  // image. Both terms are registered a state ahead, because synthesis folds a select after
  // the subtract back into its operand. The high half of the input base is added in every
  // unit state, which repeats the same sum, and the base is first read by the unit's loads.
  always_ff @(posedge clk_i) begin
    if (step_col) begin
      {out_base_carry_q, out_base_q[LowW-1:0]} <= step_low(
          out_base_q, layer_i.out_col_step, StepAdd
      );
      {ofs_base_carry_q, ofs_base_q[LowW-1:0]} <= step_low(
          ofs_base_q, layer_i.ofs_col_step, StepAdd
      );
    end else if (finish_step && col_step_q) begin
      out_base_q[AxiAddrW-1:LowW] <= step_high(
          out_base_q, layer_i.out_col_step, out_base_carry_q, StepAdd
      );
      ofs_base_q[AxiAddrW-1:LowW] <= step_high(
          ofs_base_q, layer_i.ofs_col_step, ofs_base_carry_q, StepAdd
      );
    end else if ((reach_i && (ox0_q == '0)) || skip_base_i) begin
      out_base_q <= out_row_q;
      ofs_base_q <= ofs_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reach_i) begin
      row_term_q <= (origin_y_q < coord_t'(layer_i.margin)) ? '0 : row_pad_q;
      col_term_q <= (origin_x_q < coord_t'(layer_i.margin)) ? '0 : col_pad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_i) begin
      {in_row_borrow_q, in_row_q[LowW-1:0]} <= step_low(layer_i.in_base, row_term_q, StepSubtract);
    end else if (base_i) begin
      in_row_q[AxiAddrW-1:LowW] <=
          step_high(layer_i.in_base, row_term_q, in_row_borrow_q, StepSubtract);
    end
  end

  always_ff @(posedge clk_i) begin
    if (base_i) begin
      {in_base_borrow_q, in_base_q[LowW-1:0]} <= step_low(in_row_q, col_term_q, StepSubtract);
    end else if (unit_i) begin
      in_base_q[AxiAddrW-1:LowW] <= step_high(in_row_q, col_term_q, in_base_borrow_q, StepSubtract);
    end
  end

  always_comb begin
    position_o     = '0;
    position_o.ox0 = ox0_q;
    position_o.oy0 = oy0_q;
  end

  assign tile_w_o   = tile_w_q;
  assign tile_h_o   = tile_h_q;
  assign last_x_o   = last_x_q;
  assign last_y_o   = last_y_q;
  assign origin_x_o = origin_x_q;
  assign origin_y_o = origin_y_q;
  assign window_x_o = window_x_q;
  assign window_y_o = window_y_q;
  assign cols_o     = cols_q;
  assign rows_o     = rows_q;
  assign in_base_o  = in_base_q;
  assign out_base_o = out_base_q;
  assign ofs_base_o = ofs_base_q;

endmodule
