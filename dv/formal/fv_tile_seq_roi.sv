module fv_tile_seq_roi
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cmd_all_clear_i,
    input logic        cmd_roi_valid_i,
    input kb_compute_t cmd_roi_i,
    input logic        roi_step_ready_i
);

  // a walk of at most four bins to a row and eight bin rows to a pair
  localparam int unsigned BinIndexW = 2;
  localparam int unsigned LineW = 3;
  localparam logic [LineW-1:0] LineLast = '1;

  logic                          init_q = 1'b1;
  logic                          roi_cmd_ready;
  logic                          roi_busy;
  logic                          roi_step_valid;
  kb_step_t                      roi_step;
  kb_deform_step_t               roi_deform;
  kb_attn_step_t                 roi_point;

  logic                          entry_fire;
  logic                          compute_fire;
  logic                          pair_open_q;
  logic                          started_q;
  logic            [  LineW-1:0] line_q;
  logic            [RoiSumW-1:0] sample_n;
  logic            [RoiSumW-1:0] bin_n;
  logic            [RoiSumW-1:0] sample_row_m;
  logic            [RoiSumW-1:0] line_m;
  logic            [RoiSumW-1:0] expect_sample_y;
  logic            [RoiSumW-1:0] expect_sample_x;
  logic            [RoiSumW-1:0] expect_sample_row_y;
  logic            [RoiSumW-1:0] expect_sample_row_x;
  logic            [RoiSumW-1:0] expect_bin_y;
  logic            [RoiSumW-1:0] expect_bin_x;
  logic            [RoiSumW-1:0] expect_row_y;
  logic            [RoiSumW-1:0] expect_row_x;
  logic            [RoiSumW-1:0] next_sample_y;
  logic            [RoiSumW-1:0] next_sample_x;
  logic            [        1:0] samples_last;
  logic                          gen_busy;

  kb_tile_seq_roi u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_all_clear_i     (cmd_all_clear_i),
      .cmd_roi_valid_i     (cmd_roi_valid_i),
      .cmd_roi_i           (cmd_roi_i),
      .roi_cmd_ready_o     (roi_cmd_ready),
      .roi_busy_o          (roi_busy),
      .roi_step_valid_o    (roi_step_valid),
      .roi_step_o          (roi_step),
      .roi_deform_o        (roi_deform),
      .roi_point_o         (roi_point),
      .roi_step_ready_i    (roi_step_ready_i),
      .roi_attn_map_write_o(),
      .roi_attn_map_o      (),
      .attn_roi_map_i      ('0)
  );

  // k steps of a Q16.16 step vector, for a small count k
  function automatic logic [RoiSumW-1:0] steps(logic [RoiSumW-1:0] count,
                                               logic signed [RoiCoordW-1:0] step);
    return count * RoiSumW'(step);
  endfunction

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign entry_fire   = cmd_roi_valid_i && roi_cmd_ready && cmd_roi_i.roi_entry;
  assign compute_fire = cmd_roi_valid_i && roi_cmd_ready && !cmd_roi_i.roi_entry;

  // The walker's contract: ROI shapes in range, a restart first after each entry, one bin grid
  // and s for the COMPUTEs of an ROI, and a walk of bounded size.
  always_comb begin
    assume (rst_ni == !init_q);
    assume (cmd_roi_i.op == OpRoi);
    assume (cmd_roi_i.tile_w != '0);
    assume (cmd_roi_i.tile_h != '0);
    assume (cmd_roi_i.tile_w <= 8'(1 << BinIndexW));
    assume (cmd_roi_i.tile_h <= 8'(TilePixels));
    assume (cmd_roi_i.roi_samples_log2 != 2'd3);
    if (!pair_open_q && !cmd_roi_i.roi_entry) begin
      assume (!cmd_roi_valid_i || cmd_roi_i.roi_restart);
    end
    if (pair_open_q && !cmd_roi_i.roi_entry) begin
      assume (!cmd_roi_valid_i || (cmd_roi_i.tile_w - 1'b1 == 8'(u_dut.map_q.cols_last)
          && cmd_roi_i.roi_width_bins == u_dut.map_q.width_bins
          && cmd_roi_i.roi_samples_log2 == u_dut.map_q.samples_log2));
    end
    assume (!(u_dut.gen_fire && u_dut.line_end && (line_q == LineLast)));
  end

  // bin rows walked since the pair's restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_open_q <= 1'b0;
      started_q <= 1'b0;
      line_q <= '0;
    end else if (cmd_all_clear_i) begin
      pair_open_q <= 1'b0;
      started_q <= 1'b0;
      line_q <= '0;
    end else begin
      if (entry_fire) begin
        pair_open_q <= 1'b0;
      end else if (compute_fire) begin
        pair_open_q <= 1'b1;
      end
      if (entry_fire) begin
        started_q <= 1'b0;
        line_q <= '0;
      end else if (u_dut.gen_load && u_dut.load_restart && pair_open_q) begin
        started_q <= 1'b1;
        line_q <= '0;
      end else if (u_dut.gen_fire && u_dut.line_end) begin
        line_q <= line_q + 1'b1;
      end
    end
  end

  // n = bin s + b samples along u and m = row s + a down v from P0, each product by its part
  assign sample_n = RoiSumW'(u_dut.sample_q);
  assign bin_n = RoiSumW'(u_dut.bin_q[BinIndexW-1:0]) << u_dut.map_q.samples_log2;
  assign sample_row_m = RoiSumW'(u_dut.sample_row_q);
  assign line_m = RoiSumW'(line_q) << u_dut.map_q.samples_log2;
  assign samples_last = 2'((1 << u_dut.map_q.samples_log2) - 1);

  assign expect_row_y = RoiSumW'(u_dut.affine_q.p0_y) + steps(line_m, u_dut.affine_q.v_y);
  assign expect_row_x = RoiSumW'(u_dut.affine_q.p0_x) + steps(line_m, u_dut.affine_q.v_x);
  assign expect_bin_y = u_dut.row_start_q.y + steps(bin_n, u_dut.affine_q.u_y);
  assign expect_bin_x = u_dut.row_start_q.x + steps(bin_n, u_dut.affine_q.u_x);
  assign expect_sample_row_y = u_dut.bin_start_q.y + steps(sample_row_m, u_dut.affine_q.v_y);
  assign expect_sample_row_x = u_dut.bin_start_q.x + steps(sample_row_m, u_dut.affine_q.v_x);
  assign expect_sample_y = RoiSumW'(u_dut.affine_q.p0_y) + steps(
      bin_n, u_dut.affine_q.u_y
  ) + steps(
      sample_n, u_dut.affine_q.u_y
  ) + steps(
      line_m, u_dut.affine_q.v_y
  ) + steps(
      sample_row_m, u_dut.affine_q.v_y
  );
  assign expect_sample_x = RoiSumW'(u_dut.affine_q.p0_x) + steps(
      bin_n, u_dut.affine_q.u_x
  ) + steps(
      sample_n, u_dut.affine_q.u_x
  ) + steps(
      line_m, u_dut.affine_q.v_x
  ) + steps(
      sample_row_m, u_dut.affine_q.v_x
  );
  assign next_sample_y = u_dut.sample_row_start_q.y + steps(sample_n, u_dut.affine_q.u_y);
  assign next_sample_x = u_dut.sample_row_start_q.x + steps(sample_n, u_dut.affine_q.u_x);

  // the generator holds a COMPUTE or has one to load
  assign gen_busy = u_dut.gen_valid_q || (u_dut.gen_ptr_q != u_dut.write_ptr_q);

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      a_roi_map_held :
      assert (!(gen_busy || pair_open_q) || (u_dut.map_q.samples_log2 != 2'd3
          && u_dut.map_q.cols_last < PixelW'(1 << BinIndexW)));
      a_roi_started_open : assert (!started_q || pair_open_q);

      // the bin and bin-row steps that the COMPUTEs of the open ROI wrote
      a_roi_steps_shifted :
      assert (!pair_open_q || (u_dut.step_bin_q.y == (u_dut.step_u.y << u_dut.map_q.samples_log2)
          && u_dut.step_bin_q.x == (u_dut.step_u.x << u_dut.map_q.samples_log2)
          && u_dut.step_row_q.y == (u_dut.step_v.y << u_dut.map_q.samples_log2)
          && u_dut.step_row_q.x == (u_dut.step_v.x << u_dut.map_q.samples_log2)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && started_q) begin
      // the sample position, P0 + n u + m v
      a_roi_gen_sample :
      assert (u_dut.pos_q.y == expect_sample_y && u_dut.pos_q.x == expect_sample_x);

      // each register from the one above it: sample row, bin, bin row and P0
      a_roi_gen_step : assert (u_dut.pos_q.y == next_sample_y && u_dut.pos_q.x == next_sample_x);
      a_roi_gen_sample_row :
      assert (u_dut.sample_row_start_q.y == expect_sample_row_y
          && u_dut.sample_row_start_q.x == expect_sample_row_x);
      a_roi_gen_bin :
      assert (u_dut.bin_start_q.y == expect_bin_y && u_dut.bin_start_q.x == expect_bin_x);
      a_roi_gen_row :
      assert (u_dut.row_start_q.y == expect_row_y && u_dut.row_start_q.x == expect_row_x);

      // the walk counters stay inside the bin grid, and an idle generator waits at a row start
      a_roi_gen_counters :
      assert (!u_dut.gen_valid_q || (u_dut.sample_q <= samples_last
          && u_dut.sample_row_q <= samples_last && u_dut.bin_q <= u_dut.map_q.cols_last));
      a_roi_gen_idle :
      assert (u_dut.gen_valid_q || (u_dut.sample_q == '0
          && u_dut.sample_row_q == '0 && u_dut.bin_q == '0));
    end
  end

endmodule
