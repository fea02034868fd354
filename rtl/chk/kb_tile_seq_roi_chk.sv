module kb_tile_seq_roi_chk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cmd_all_clear_i,
    input logic                          cmd_roi_valid_i,
    input kb_compute_t                   cmd_roi_i,
    input logic                          roi_cmd_ready_o,
    input logic                          roi_busy_o,
    input logic                          roi_step_valid_o,
    input kb_step_t                      roi_step_o,
    input kb_deform_step_t               roi_deform_o,
    input kb_attn_step_t                 roi_point_o,
    input logic                          roi_step_ready_i,
    // generator
    input logic                          gen_valid_q,
    input logic                          gen_fire,
    input logic                          gen_load,
    input logic                          load_restart,
    input logic                          line_end,
    input logic            [        1:0] sample_q,
    input logic            [        1:0] sample_row_q,
    input logic            [ PixelW-1:0] bin_q,
    input logic            [        1:0] samples_log2,
    input logic            [ PixelW-1:0] cols_last,
    input kb_roi_affine_t                affine_q,
    input logic signed     [RoiSumW-1:0] pos_y_q,
    input logic signed     [RoiSumW-1:0] pos_x_q,
    input logic signed     [RoiSumW-1:0] sample_row_start_y_q,
    input logic signed     [RoiSumW-1:0] sample_row_start_x_q,
    input logic signed     [RoiSumW-1:0] bin_start_y_q,
    input logic signed     [RoiSumW-1:0] bin_start_x_q,
    input logic signed     [RoiSumW-1:0] row_start_y_q,
    input logic signed     [RoiSumW-1:0] row_start_x_q,
    input logic signed     [RoiSumW-1:0] step_bin_y_q,
    input logic signed     [RoiSumW-1:0] step_bin_x_q,
    input logic signed     [RoiSumW-1:0] step_row_y_q,
    input logic signed     [RoiSumW-1:0] step_row_x_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ComputeSlots = 8;
  localparam int unsigned ComputeSlotW = $clog2(ComputeSlots);
  localparam int unsigned LineW = 8;

  typedef struct packed {
    kb_roi_affine_t affine;
    kb_compute_t    cmd;
    logic [LineW-1:0] pair_row;
  } roi_compute_t;

  // Exact position of a sample, rounded, moved by the border rule and kept two pixels from the
  // map when farther out, in 1/64 pixel.
  function automatic longint placed(longint p0, longint u, longint v, longint n, longint m,
                                    longint size);
    longint sum;
    longint rounded;
    sum = p0 + n * u + m * v;
    rounded = (sum + 512) >>> 10;
    if (rounded >= -64 && rounded < 0) rounded = 0;
    if (rounded > 64 * (size - 1) && rounded <= 64 * size) rounded = 64 * (size - 1);
    if (rounded < -128) rounded = -128;
    if (rounded > 64 * (size + 1)) rounded = 64 * (size + 1);
    return rounded;
  endfunction

  function automatic logic signed [RoiSumW-1:0] affine_sum(
      logic signed [RoiCoordW-1:0] p0, logic signed [RoiCoordW-1:0] u,
      logic signed [RoiCoordW-1:0] v, longint n, longint m);
    return RoiSumW'(longint'(p0) + n * longint'(u) + m * longint'(v));
  endfunction

  logic                            entry_fire;
  logic                            compute_fire;
  logic                            step_fire;
  logic                            step_stall;
  kb_roi_affine_t                  entry_q;
  logic                            entry_seen_q;
  logic                            pair_open_q;
  logic           [     LineW-1:0] pair_rows_q;
  // verilator lint_off UNUSEDSIGNAL
  kb_compute_t                     held_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                            held_valid_q;
  roi_compute_t                    computes_q       [ComputeSlots];
  logic           [ComputeSlotW:0] accept_q;
  logic           [ComputeSlotW:0] walk_q;
  roi_compute_t                    walk_cmd;
  int                              samples;
  int                              exp_sample_q;
  int                              exp_sample_row_q;
  int                              exp_bin_q;
  int                              exp_row_q;
  logic                            exp_outside;
  logic                            exp_point_last;
  logic                            exp_step_last;
  logic signed    [  AttnPosW-1:0] exp_pos_y;
  logic signed    [  AttnPosW-1:0] exp_pos_x;

  // generator position in samples from P0, along u and along v
  logic                            gen_started_q;
  logic           [     LineW-1:0] gen_line_q;
  longint                          gen_bin_n;
  longint                          gen_row_m;

  assign entry_fire = cmd_roi_valid_i && roi_cmd_ready_o && cmd_roi_i.roi_entry;
  assign compute_fire = cmd_roi_valid_i && roi_cmd_ready_o && !cmd_roi_i.roi_entry;
  assign step_fire = roi_step_valid_o && roi_step_ready_i;
  assign step_stall = roi_step_valid_o && !roi_step_ready_i && !cmd_all_clear_i;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // input contract: shapes in range, an entry first, and one map per ROI
  a_roi_compute_shape :
  assert property (cmd_roi_valid_i && !cmd_roi_i.roi_entry
                   |-> cmd_roi_i.tile_w != '0 && cmd_roi_i.tile_h != '0
                   && 16'(cmd_roi_i.tile_w) * 16'(cmd_roi_i.tile_h) <= 16'(TilePixels)
                   && cmd_roi_i.roi_width_bins <= cmd_roi_i.tile_w
                   && cmd_roi_i.roi_samples_log2 != 2'd3 && cmd_roi_i.in_w != '0
                   && cmd_roi_i.in_h != '0);

  a_roi_entry_first :
  assert property (compute_fire |-> entry_seen_q);

  a_roi_restart_first :
  assert property (compute_fire && !pair_open_q |-> cmd_roi_i.roi_restart);

  a_roi_pair_rows :
  assert property (compute_fire
                   |-> (cmd_roi_i.roi_restart ? 9'd0 : 9'(pair_rows_q)) + 9'(cmd_roi_i.tile_h)
                   <= 9'(RoiOutHMax));

  a_roi_map_of_entry :
  assert property (compute_fire && held_valid_q
                   |-> cmd_roi_i.in_w == held_q.in_w && cmd_roi_i.in_h == held_q.in_h
                   && cmd_roi_i.window_x == held_q.window_x && cmd_roi_i.window_y == held_q.window_y
                   && cmd_roi_i.window_w == held_q.window_w && cmd_roi_i.window_h == held_q.window_h
                   && cmd_roi_i.half_width == held_q.half_width
                   && cmd_roi_i.line_base == held_q.line_base
                   && cmd_roi_i.line_row_stride == held_q.line_row_stride
                   && cmd_roi_i.line_group_stride == held_q.line_group_stride
                   && cmd_roi_i.tile_w == held_q.tile_w
                   && cmd_roi_i.roi_width_bins == held_q.roi_width_bins
                   && cmd_roi_i.roi_samples_log2 == held_q.roi_samples_log2);

  a_roi_entry_idle :
  assert property (entry_fire |-> !roi_busy_o);

  a_roi_step_held :
  assert property (step_stall |=> roi_step_valid_o && $stable(
      roi_step_o
  ) && $stable(
      roi_point_o
  ) && $stable(
      roi_deform_o
  ));

  // every step against the walk of its own COMPUTE
  assign walk_cmd = computes_q[walk_q[ComputeSlotW-1:0]];
  assign samples = 1 << int'(walk_cmd.cmd.roi_samples_log2);
  assign exp_outside = (exp_bin_q >= int'(walk_cmd.cmd.roi_width_bins));
  assign exp_point_last = exp_outside
      || ((exp_sample_q == samples - 1) && (exp_sample_row_q == samples - 1));
  assign exp_step_last = exp_point_last && (exp_bin_q == int'(walk_cmd.cmd.tile_w) - 1)
      && (exp_row_q == int'(walk_cmd.cmd.tile_h) - 1);

  always_comb begin
    longint n;
    longint m;
    n = longint'(exp_bin_q * samples) + longint'(exp_sample_q);
    m = longint'(int'(walk_cmd.pair_row) * samples) + longint'(exp_row_q * samples)
        + longint'(exp_sample_row_q);
    exp_pos_y = AttnPosW'(placed(
      longint'(walk_cmd.affine.p0_y),
      longint'(walk_cmd.affine.u_y),
      longint'(walk_cmd.affine.v_y),
      n,
      m,
      longint'(walk_cmd.cmd.in_h)
    ));
    exp_pos_x = AttnPosW'(placed(
      longint'(walk_cmd.affine.p0_x),
      longint'(walk_cmd.affine.u_x),
      longint'(walk_cmd.affine.v_x),
      n,
      m,
      longint'(walk_cmd.cmd.in_w)
    ));
    if (exp_outside) begin
      exp_pos_y = -AttnPosW'(128);
      exp_pos_x = -AttnPosW'(128);
    end
  end

  a_roi_step_position :
  assert property (roi_step_valid_o
                   |-> roi_point_o.base_y == exp_pos_y && roi_point_o.base_x == exp_pos_x);

  a_roi_step_order :
  assert property (roi_step_valid_o
                   |-> roi_step_o.tag.pixel
                   == PixelW'(exp_row_q * int'(walk_cmd.cmd.tile_w) + exp_bin_q)
                   && roi_step_o.tag.point_last == exp_point_last
                   && roi_step_o.tag.instr_last == exp_step_last
                   && roi_step_o.tag.pass_start
                   == (exp_point_last && exp_row_q == 0 && exp_bin_q == 0)
                   && roi_step_o.tag.c_done == (exp_step_last && walk_cmd.cmd.c_last)
                   && roi_step_o.tag.a_done
                   == (exp_step_last && walk_cmd.cmd.a_last && !walk_cmd.cmd.a_unused));

  a_roi_point_count :
  assert property (roi_step_valid_o
                   |-> int'(roi_step_o.tag.query_last_point) + 1
                   == (exp_outside ? 1 : samples * samples));

  a_roi_step_shape :
  assert property (roi_step_valid_o
                   |-> roi_step_o.tag.roi && roi_step_o.tag.attn && roi_step_o.tag.first_pass
                   && !roi_step_o.tag.replay && !roi_step_o.tag.replay_write
                   && !roi_step_o.tag.stage_low && roi_step_o.deform && !roi_step_o.int4
                   && roi_step_o.tag.acc_map_low == (walk_cmd.cmd.roi_samples_log2 != '0)
                   && roi_step_o.mask_en == (walk_cmd.cmd.roi_samples_log2 != '0)
                   && roi_point_o.samples_log2 == walk_cmd.cmd.roi_samples_log2
                   && roi_point_o.load_group_odd
                   == (walk_cmd.cmd.first_group[0] ^ walk_cmd.cmd.slice_first_group[0])
                   && roi_step_o.tag.c_buffer == walk_cmd.cmd.c_buffer
                   && roi_step_o.tag.a_buffer == walk_cmd.cmd.a_buffer
                   && roi_step_o.group == walk_cmd.cmd.first_group);

  // a step's map and window fields are those of its own COMPUTE
  a_roi_own_map :
  assert property (roi_step_valid_o
                   |-> roi_step_o.in_w == walk_cmd.cmd.in_w && roi_step_o.in_h == walk_cmd.cmd.in_h
                   && roi_step_o.window_x == walk_cmd.cmd.window_x
                   && roi_step_o.window_y == walk_cmd.cmd.window_y
                   && roi_step_o.half_width == walk_cmd.cmd.half_width
                   && roi_point_o.spad_base == ActAddrW'(walk_cmd.cmd.plane)
                   && roi_deform_o.window_w == walk_cmd.cmd.window_w
                   && roi_deform_o.window_h == walk_cmd.cmd.window_h
                   && roi_deform_o.in_base == walk_cmd.cmd.line_base
                   && roi_deform_o.in_row_stride == walk_cmd.cmd.line_row_stride
                   && roi_deform_o.in_group_stride == walk_cmd.cmd.line_group_stride
                   && !roi_deform_o.o_done);

  a_roi_step_of_compute :
  assert property (roi_step_valid_o |-> walk_q != accept_q);

  // The generator's registers hold P0 + n u + m v, n samples along a bin row and m down a bin
  // column, for the sample, its sample row, its bin and its bin row.
  assign gen_bin_n = longint'(bin_q) << samples_log2;
  assign gen_row_m = longint'(gen_line_q) << samples_log2;

  a_roi_gen_row :
  assert property (gen_started_q |-> row_start_y_q == affine_sum(
      affine_q.p0_y, affine_q.u_y, affine_q.v_y, 0, gen_row_m
  ) && row_start_x_q == affine_sum(
      affine_q.p0_x, affine_q.u_x, affine_q.v_x, 0, gen_row_m
  ));

  a_roi_gen_bin :
  assert property (gen_started_q |-> bin_start_y_q == affine_sum(
      affine_q.p0_y, affine_q.u_y, affine_q.v_y, gen_bin_n, gen_row_m
  ) && bin_start_x_q == affine_sum(
      affine_q.p0_x, affine_q.u_x, affine_q.v_x, gen_bin_n, gen_row_m
  ));

  a_roi_gen_sample_row :
  assert property (gen_started_q |-> sample_row_start_y_q == affine_sum(
      affine_q.p0_y, affine_q.u_y, affine_q.v_y, gen_bin_n, gen_row_m + longint'(sample_row_q)
  ) && sample_row_start_x_q == affine_sum(
      affine_q.p0_x, affine_q.u_x, affine_q.v_x, gen_bin_n, gen_row_m + longint'(sample_row_q)
  ));

  a_roi_gen_sample :
  assert property (gen_started_q |-> pos_y_q == affine_sum(
      affine_q.p0_y,
      affine_q.u_y,
      affine_q.v_y,
      gen_bin_n + longint'(sample_q),
      gen_row_m + longint'(sample_row_q)
  ) && pos_x_q == affine_sum(
      affine_q.p0_x,
      affine_q.u_x,
      affine_q.v_x,
      gen_bin_n + longint'(sample_q),
      gen_row_m + longint'(sample_row_q)
  ));

  a_roi_gen_step :
  assert property (gen_started_q
                   |-> pos_y_q == sample_row_start_y_q + RoiSumW'(longint'(sample_q)
                   * longint'(affine_q.u_y))
                   && pos_x_q == sample_row_start_x_q + RoiSumW'(longint'(sample_q)
                   * longint'(affine_q.u_x)));

  // the bin and bin-row steps that the COMPUTE's own sample count gives
  a_roi_steps_shifted :
  assert property (gen_valid_q
                   |-> step_bin_y_q == (RoiSumW'(affine_q.u_y) << samples_log2)
                   && step_bin_x_q == (RoiSumW'(affine_q.u_x) << samples_log2)
                   && step_row_y_q == (RoiSumW'(affine_q.v_y) << samples_log2)
                   && step_row_x_q == (RoiSumW'(affine_q.v_x) << samples_log2));

  // the walk counters stay inside the bin grid, and an idle generator waits at a row start
  a_roi_gen_counters :
  assert property (gen_started_q && gen_valid_q
                   |-> int'(sample_q) < (1 << samples_log2)
                   && int'(sample_row_q) < (1 << samples_log2) && bin_q <= cols_last);

  a_roi_gen_idle :
  assert property (gen_started_q && !gen_valid_q
                   |-> sample_q == '0 && sample_row_q == '0 && bin_q == '0);

  c_roi_restart_while_walking :
  cover property (gen_load && load_restart && gen_fire);

  c_roi_pair_continues :
  cover property (gen_load && !load_restart && gen_fire);

  c_roi_step_stall :
  cover property (step_stall);

  for (genvar s = 0; s < 3; s++) begin : g_samples
    c_roi_samples :
    cover property (step_fire && roi_step_o.tag.point_last && !exp_outside
                    && walk_cmd.cmd.roi_samples_log2 == 2'(s));
  end

  c_roi_outside_bin :
  cover property (step_fire && exp_outside);

  c_roi_no_bin_sampled :
  cover property (compute_fire && cmd_roi_i.roi_width_bins == '0);

  c_roi_every_bin_sampled :
  cover property (compute_fire && cmd_roi_i.roi_width_bins == cmd_roi_i.tile_w);

  c_roi_border_low :
  cover property (step_fire && !exp_outside && (roi_point_o.base_x == '0));

  c_roi_border_high :
  cover property (step_fire && !exp_outside
                  && (roi_point_o.base_x == AttnPosW'({roi_step_o.in_w - 1'b1, 6'd0})));

  c_roi_far :
  cover property (step_fire && !exp_outside && (roi_point_o.base_x == -AttnPosW'(128)));

  c_roi_border_low_y :
  cover property (step_fire && !exp_outside && (roi_point_o.base_y == '0));

  c_roi_border_high_y :
  cover property (step_fire && !exp_outside
                  && (roi_point_o.base_y == AttnPosW'({roi_step_o.in_h - 1'b1, 6'd0})));

  c_roi_far_y :
  cover property (step_fire && !exp_outside && (roi_point_o.base_y == -AttnPosW'(128)));

  // model state
  always_ff @(posedge clk_i) begin
    if (entry_fire) begin
      entry_q <= kb_entry_roi(cmd_roi_i);
    end
    if (compute_fire) begin
      held_q <= cmd_roi_i;
      computes_q[accept_q[ComputeSlotW-1:0]] <= '{
          affine: entry_q,
          cmd: cmd_roi_i,
          pair_row: cmd_roi_i.roi_restart ? '0 : pair_rows_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_seen_q <= 1'b0;
      pair_open_q <= 1'b0;
      pair_rows_q <= '0;
      held_valid_q <= 1'b0;
      accept_q <= '0;
      walk_q <= '0;
      exp_sample_q <= 0;
      exp_sample_row_q <= 0;
      exp_bin_q <= 0;
      exp_row_q <= 0;
    end else if (cmd_all_clear_i) begin
      entry_seen_q <= 1'b0;
      pair_open_q <= 1'b0;
      pair_rows_q <= '0;
      held_valid_q <= 1'b0;
      accept_q <= '0;
      walk_q <= '0;
      exp_sample_q <= 0;
      exp_sample_row_q <= 0;
      exp_bin_q <= 0;
      exp_row_q <= 0;
    end else begin
      if (entry_fire) begin
        entry_seen_q <= 1'b1;
        pair_open_q  <= 1'b0;
        held_valid_q <= 1'b0;
      end
      if (compute_fire) begin
        accept_q <= accept_q + 1'b1;
        pair_open_q <= 1'b1;
        held_valid_q <= 1'b1;
        pair_rows_q <= (cmd_roi_i.roi_restart ? '0 : pair_rows_q) + LineW'(cmd_roi_i.tile_h);
      end
      if (step_fire) begin
        if (exp_step_last) begin
          walk_q <= walk_q + 1'b1;
          exp_sample_q <= 0;
          exp_sample_row_q <= 0;
          exp_bin_q <= 0;
          exp_row_q <= 0;
        end else if (!exp_point_last) begin
          exp_sample_q <= (exp_sample_q == samples - 1) ? 0 : exp_sample_q + 1;
          exp_sample_row_q <= exp_sample_row_q + int'(exp_sample_q == samples - 1);
        end else begin
          exp_sample_q <= 0;
          exp_sample_row_q <= 0;
          if (exp_bin_q == int'(walk_cmd.cmd.tile_w) - 1) begin
            exp_bin_q <= 0;
            exp_row_q <= exp_row_q + 1;
          end else begin
            exp_bin_q <= exp_bin_q + 1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_started_q <= 1'b0;
      gen_line_q <= '0;
    end else if (cmd_all_clear_i) begin
      gen_started_q <= 1'b0;
      gen_line_q <= '0;
    end else if (entry_fire) begin
      gen_started_q <= 1'b0;
      gen_line_q <= '0;
    end else if (gen_load && load_restart) begin
      gen_started_q <= 1'b1;
      gen_line_q <= '0;
    end else if (gen_fire && line_end) begin
      gen_line_q <= gen_line_q + 1'b1;
    end
  end

endmodule
