module kb_mac_array
  import kb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_all_clear_i,
    input  logic                        interp_mac_valid_i,
    input  kb_act_vec_t                 interp_mac_i,
    input  logic                        seq_mac_shadow_we_i,
    input  logic         [         3:0] seq_mac_shadow_row_i,
    input  logic         [WgtWordW-1:0] seq_mac_shadow_data_i,
    output logic                        mac_seq_swap_o,
    output logic                        mac_acc_read_valid_o,
    output kb_acc_read_t                mac_acc_read_o,
    output logic                        mac_acc_csa_valid_o,
    output kb_acc_csa_t                 mac_acc_csa_o,
    output logic                        mac_host_fire_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned HighActW = ByteW + NibbleW;

  // Row operands of the columns: the activation of the low nibble, that of its top bit
  // (negated in INT4 mode, where the bit weighs -8), the activation of the high nibble
  // (scaled by 16 in INT8 mode) and its negation for the high nibble's top bit.
  typedef struct packed {
    logic [ByteW-1:0]    low;
    logic [ByteW:0]      low_last;
    logic [HighActW-1:0] high;
    logic [HighActW:0]   high_last;
  } row_operand_t;

  typedef logic [ArrayCols-1:0][ByteW-1:0] weight_row_t;

  typedef struct packed {
    logic [PixelW-1:0] pixel;
    logic              c_buffer;
    logic              first_pass;
    logic              c_done;
    logic              acc_map_low;
  } step_info_t;

  weight_row_t                                            shadow_q         [ArrayRows];
  weight_row_t                                            active_q         [ArrayRows];
  logic                                                   swap_d0;

  row_operand_t [ArrayRows-1:0]                           operand_d0;
  row_operand_t [ArrayRows-1:0]                           operand_q1;
  logic                                                   valid_q1;
  logic                                                   swap_q1;
  step_info_t                                             tag_q1;
  logic         [ArrayRows-1:0][    ByteW-1:0]            low_s1;
  logic         [ArrayRows-1:0][      ByteW:0]            low_last_s1;
  logic         [ArrayRows-1:0][ HighActW-1:0]            high_s1;
  logic         [ArrayRows-1:0][   HighActW:0]            high_last_s1;
  logic         [ArrayCols-1:0][ArrayRows-1:0][ByteW-1:0] column_weight_s1;
  logic         [ArrayCols-1:0][     AccW-1:0]            sum_d2;
  logic         [ArrayCols-1:0][     AccW-1:0]            carry_d2;

  logic                                                   valid_q2;
  kb_acc_csa_t                                            csa_q2;

  // shadow block, one row per write
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ArrayRows; r++) begin
      if (seq_mac_shadow_we_i && (seq_mac_shadow_row_i == 4'(r))) begin
        shadow_q[r] <= seq_mac_shadow_data_i;
      end
    end
  end

  // A pass-start step takes the shadow block on its way into the input register, so the
  // step and every later one multiply with it.
  assign swap_d0 = interp_mac_valid_i && interp_mac_i.tag.pass_start;

  always_ff @(posedge clk_i) begin
    if (swap_d0) begin
      active_q <= shadow_q;
    end
  end

  // The old sum is read as the step enters the input register, so that it is registered
  // beside the carry-save pair and stage 2 starts from flops.
  assign mac_acc_read_valid_o = interp_mac_valid_i;
  assign mac_acc_read_o.pixel = interp_mac_i.tag.pixel;
  assign mac_acc_read_o.c_buffer = interp_mac_i.tag.c_buffer;
  assign mac_acc_read_o.first_pass = interp_mac_i.tag.first_pass;
  assign mac_acc_read_o.acc_map_low = interp_mac_i.tag.acc_map_low;

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      swap_q1  <= 1'b0;
    end else if (cmd_all_clear_i) begin
      valid_q1 <= 1'b0;
      swap_q1  <= 1'b0;
    end else begin
      valid_q1 <= interp_mac_valid_i;
      swap_q1  <= swap_d0;
    end
  end

  // Row operands, formed once for all columns so that stage 1 starts from flops. In INT8
  // mode the high nibble multiplies the row's own activation.
  always_comb begin
    logic signed [ByteW-1:0] low;
    logic signed [ByteW-1:0] high;
    for (int r = 0; r < ArrayRows; r++) begin
      low = signed'(interp_mac_i.data[ByteW*r+:ByteW]);
      high = signed'(interp_mac_i.data[ActWordW+ByteW*r+:ByteW]);
      operand_d0[r].low = low;
      operand_d0[r].low_last = interp_mac_i.int4 ? -(ByteW + 1)'(low) : (ByteW + 1)'(low);
      operand_d0[r].high = interp_mac_i.int4 ? HighActW'(high) : {low, {NibbleW{1'b0}}};
      operand_d0[r].high_last = -(HighActW + 1)'(signed'(operand_d0[r].high));
    end
  end

  always_ff @(posedge clk_i) begin
    if (interp_mac_valid_i) begin
      tag_q1 <= '{
          pixel: interp_mac_i.tag.pixel,
          c_buffer: interp_mac_i.tag.c_buffer,
          first_pass: interp_mac_i.tag.first_pass,
          c_done: interp_mac_i.tag.c_done,
          acc_map_low: interp_mac_i.tag.acc_map_low
      };
      operand_q1 <= operand_d0;
    end
  end

  // stage 1, multiply and reduce

  always_comb begin
    for (int r = 0; r < ArrayRows; r++) begin
      low_s1[r] = operand_q1[r].low;
      low_last_s1[r] = operand_q1[r].low_last;
      high_s1[r] = operand_q1[r].high;
      high_last_s1[r] = operand_q1[r].high_last;
    end
  end

  always_comb begin
    for (int c = 0; c < ArrayCols; c++) begin
      for (int r = 0; r < ArrayRows; r++) begin
        column_weight_s1[c][r] = active_q[r][c];
      end
    end
  end

  for (genvar c = 0; c < ArrayCols; c++) begin : g_column
    kb_mac_column u_column (
        .low_i      (low_s1),
        .low_last_i (low_last_s1),
        .high_i     (high_s1),
        .high_last_i(high_last_s1),
        .weight_i   (column_weight_s1[c]),
        .sum_o      (sum_d2[c]),
        .carry_o    (carry_d2[c])
    );
  end

  // stage 1 register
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
      csa_q2 <= '{
          pixel: tag_q1.pixel,
          c_buffer: tag_q1.c_buffer,
          first_pass: tag_q1.first_pass,
          c_done: tag_q1.c_done,
          acc_map_low: tag_q1.acc_map_low,
          sum: sum_d2,
          carry: carry_d2
      };
    end
  end

  assign mac_acc_csa_valid_o = valid_q2;
  assign mac_acc_csa_o = csa_q2;
  assign mac_seq_swap_o = swap_q1;
  assign mac_host_fire_o = valid_q1;

endmodule
