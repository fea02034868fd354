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

  typedef logic [ArrayCols-1:0][ByteW-1:0] weight_row_t;

  typedef struct packed {
    logic [PixelW-1:0] pixel;
    logic              c_buffer;
    logic              first_pass;
    logic              c_done;
  } step_info_t;

  weight_row_t                                            shadow_q         [ArrayRows];
  weight_row_t                                            active_q         [ArrayRows];
  logic                                                   swap_d0;

  logic        [2*ActWordW-1:0]                           act_d0;
  logic                                                   valid_q1;
  logic                                                   swap_q1;
  step_info_t                                             tag_q1;
  logic        [2*ActWordW-1:0]                           act_q1;
  logic                                                   int4_q1;
  logic        [ ArrayRows-1:0][    ByteW-1:0]            low_act_s1;
  logic        [ ArrayRows-1:0][    ByteW-1:0]            low_last_s1;
  logic        [ ArrayRows-1:0][ HighActW-1:0]            high_act_s1;
  logic        [ ArrayCols-1:0][ArrayRows-1:0][ByteW-1:0] column_weight_s1;
  logic        [ ArrayCols-1:0][     AccW-1:0]            sum_d2;
  logic        [ ArrayCols-1:0][     AccW-1:0]            carry_d2;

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

  // The high half carries the activation of each row's high product, which is the
  // row's own channel in INT8 mode. The mux sits here once instead of in every column.
  assign act_d0 = {
    interp_mac_i.int4 ? interp_mac_i.data[2*ActWordW-1:ActWordW] : interp_mac_i.data[ActWordW-1:0],
    interp_mac_i.data[ActWordW-1:0]
  };

  always_ff @(posedge clk_i) begin
    if (interp_mac_valid_i) begin
      tag_q1 <= '{
          pixel: interp_mac_i.tag.pixel,
          c_buffer: interp_mac_i.tag.c_buffer,
          first_pass: interp_mac_i.tag.first_pass,
          c_done: interp_mac_i.tag.c_done
      };
      act_q1 <= act_d0;
      int4_q1 <= interp_mac_i.int4;
    end
  end

  // stage 1, multiply and reduce

  // Operands shared by the columns. In INT8 mode the high half repeats the low activation,
  // so scaling it by 16 here puts the high nibble's products in place.
  always_comb begin
    logic [ByteW-1:0] high_act;
    for (int r = 0; r < ArrayRows; r++) begin
      low_act_s1[r] = act_q1[ByteW*r+:ByteW];
      low_last_s1[r] = low_act_s1[r] ^ {ByteW{int4_q1}};
      high_act = act_q1[ActWordW+ByteW*r+:ByteW];
      high_act_s1[r] = int4_q1 ? HighActW'(signed'(high_act)) : {high_act, {NibbleW{1'b0}}};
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
        .int4_i    (int4_q1),
        .low_i     (low_act_s1),
        .low_last_i(low_last_s1),
        .high_i    (high_act_s1),
        .weight_i  (column_weight_s1[c]),
        .sum_o     (sum_d2[c]),
        .carry_o   (carry_d2[c])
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
