module kb_agen_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   cmd_all_clear_i,
    input logic                   seq_agen_step_valid_i,
    input kb_step_t               seq_agen_step_i,
    input logic                   seq_agen_step_ready_o,
    input logic                   agen_gather_sample_valid_o,
    input kb_sample_t             agen_gather_sample_o,
    input logic                   agen_gather_sample_ready_i,
    input logic                   agen_cmd_o_free_o,
    input logic                   inside_y,
    input logic                   inside_x,
    input logic signed [PosW-1:0] window_y,
    input logic signed [PosW-1:0] window_x,
    input logic                   sample_valid_q,
    input logic                   integer_busy,
    input logic                   deform_busy,
    input logic                   deform_sample_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Depth = 4;

  logic              step_fire;
  logic              step_stall;
  logic              sample_stall;
  logic              in_image_step;
  logic       [31:0] window_word;
  /* verilator lint_off UNUSEDSIGNAL */
  kb_step_t          step;
  kb_sample_t        sample;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              sample_fire;
  logic       [ 2:0] in_flight_q;

  assign step_fire = seq_agen_step_valid_i && seq_agen_step_ready_o;
  assign sample_fire = agen_gather_sample_valid_o && agen_gather_sample_ready_i;
  assign step_stall = seq_agen_step_valid_i && !seq_agen_step_ready_o && !cmd_all_clear_i;
  assign sample_stall = agen_gather_sample_valid_o && !agen_gather_sample_ready_i
      && !cmd_all_clear_i;
  assign step = seq_agen_step_i;
  assign sample = agen_gather_sample_o;
  assign in_image_step = seq_agen_step_valid_i && !step.deform && inside_y && inside_x;
  assign window_word = 32'(window_y[HalfWidthW-1:1]) * 32'(step.half_width)
      + 32'(window_x[HalfWidthW-1:1]);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // handshakes
  a_step_held :
  assert property (step_stall |=> seq_agen_step_valid_i && $stable(seq_agen_step_i));

  a_sample_held :
  assert property (sample_stall |=> agen_gather_sample_valid_o && $stable(agen_gather_sample_o));

  a_sample_known :
  assert property (agen_gather_sample_valid_o |-> !$isunknown(agen_gather_sample_o));

  a_in_flight :
  assert property (in_flight_q <= 3'(Depth));

  a_valid_in_flight :
  assert property (agen_gather_sample_valid_o |-> in_flight_q != '0);

  // An in-image position lies inside the resident window and its group plane.
  a_in_window :
  assert property (in_image_step
                   |-> (window_y[PosW-1:HalfWidthW] == '0) && (window_x[PosW-1:HalfWidthW] == '0));

  a_in_half_width :
  assert property (in_image_step |-> 32'(window_x[HalfWidthW-1:1]) < 32'(step.half_width));

  a_in_plane :
  assert property (in_image_step |-> window_word < 32'(step.plane));

  // one path at a time, so samples leave in step order
  a_one_path :
  assert property (!(integer_busy && deform_busy));

  a_output_from_busy_path :
  assert property (deform_sample_valid |-> deform_busy && !sample_valid_q);

  // sample shape of standard steps
  a_pad_without_lanes :
  assert property (sample_valid_q
                   |-> sample.pad == !sample.lane[0].en
                   && sample.corner_valid == {2'b00, sample.lane[1].en, !sample.pad});

  a_int4_second_lane :
  assert property (sample_valid_q
                   |-> (!sample.lane[1].en || (sample.int4 && sample.lane[0].en))
                   && !sample.lane[2].en && !sample.lane[3].en);

  a_integer_hit :
  assert property (sample_valid_q
                   |-> sample.integer_pos && sample.hit && !sample.mask_en
                   && sample.frac_y == '0 && sample.frac_x == '0);

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    for (genvar m = l + 1; m < Lanes; m++) begin : g_other
      a_lanes_distinct :
      assert property (agen_gather_sample_valid_o && sample.lane[l].en && sample.lane[m].en
                       |-> sample.lane[l].bank != sample.lane[m].bank);
    end
  end

  c_switch_to_deform :
  cover property (seq_agen_step_valid_i && step.deform && integer_busy);

  c_switch_to_integer :
  cover property (seq_agen_step_valid_i && !step.deform && deform_busy);

  c_pad :
  cover property (sample_fire && sample.pad);

  c_int4 :
  cover property (sample_fire && sample.int4 && !sample.pad);

  c_stall :
  cover property (agen_gather_sample_valid_o && !agen_gather_sample_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (cmd_all_clear_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(step_fire) - 3'(sample_fire);
    end
  end

endmodule
