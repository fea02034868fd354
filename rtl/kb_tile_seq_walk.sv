module kb_tile_seq_walk
  import kb_pkg::*;
  import kb_gather_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_all_clear_i,
    input  logic            cmd_walk_valid_i,
    input  kb_compute_t     cmd_walk_i,
    output logic            walk_cmd_ready_o,
    output logic            walk_busy_o,
    output logic            seq_agen_step_valid_o,
    output kb_step_t        seq_agen_step_o,
    output kb_deform_step_t seq_agen_deform_o,
    input  logic            seq_agen_step_ready_i
);

  localparam int unsigned KernelMax = 7;
  localparam int unsigned KernelW = 3;
  localparam int unsigned TileDimW = 8;
  localparam int unsigned BlocksW = 6;
  localparam int unsigned ThresholdW = GroupW + 2;

  typedef struct packed {
    logic                       int4;
    logic                       deform;
    logic                       mask_en;
    logic [KernelW-1:0]         kernel_h;
    logic [KernelW-1:0]         kernel_w;
    logic [1:0]                 stride_h;
    logic [1:0]                 stride_w;
    logic [2:0]                 dil_h;
    logic [2:0]                 dil_w;
    logic [TileDimW-1:0]        tile_w;
    logic [TileDimW-1:0]        tile_h;
    logic signed [PosW-1:0]     origin_y;
    logic signed [PosW-1:0]     origin_x;
    logic signed [PosW-1:0]     window_y;
    logic signed [PosW-1:0]     window_x;
    logic [DimW-1:0]            in_h;
    logic [DimW-1:0]            in_w;
    logic [HalfWidthW-1:0]      half_width;
    logic [PlaneW-1:0]          plane;
    logic [7:0]                 pad_value;
    logic                       a_buffer;
    logic                       c_buffer;
    logic                       c_first;
    logic                       c_last;
    logic                       a_last;
    logic [GroupW-1:0]          group_last;
    logic                       pair;
    logic                       int4_deform;
    logic                       o_last;
    logic [1:0]                 offset_groups_log2;
    logic [2:0][ThresholdW-1:0] ofs_threshold;
    logic [HalfWidthW-1:0]      window_h;
    logic [HalfWidthW-1:0]      window_w;
    logic [LineAddrW-1:0]       line_base;
    logic [StrideW-1:0]         line_row_stride;
    logic [StrideW-1:0]         line_group_stride;
  } walk_cmd_t;

  typedef struct packed {
    walk_cmd_t          cmd;
    logic [GroupW-1:0]  first_group;
    logic [TapW-1:0]    first_tap;
    logic [BlocksW-1:0] blocks;
    logic [KernelW-1:0] ky;
    logic [KernelW-1:0] kx;
  } walk_next_t;

  typedef struct packed {
    logic signed [PosW-1:0] pos_y;
    logic signed [PosW-1:0] pos_x;
    logic signed [PosW-1:0] base_y;
    logic signed [PosW-1:0] base_x;
    logic [TileDimW-1:0]    cols_left;
    logic [TileDimW-1:0]    rows_left;
    logic [BlocksW-1:0]     blocks_left;
    logic [PixelW-1:0]      pixel;
    logic [KernelW-1:0]     ky;
    logic [KernelW-1:0]     kx;
    logic [TapW-1:0]        tap;
    logic [GroupW-1:0]      group;
    logic                   pass_start;
    logic                   first_block;
    logic                   replay;
    logic                   half;
  } walk_state_t;

  // A chunk may start in the middle of the kernel, so the first tap is split into its row and
  // column by comparing against multiples of the kernel width.
  function automatic logic [2*KernelW-1:0] split_tap(input logic [TapW-1:0] tap,
                                                     input logic [KernelW-1:0] kernel_w);
    logic [KernelW-1:0] ky;
    logic [TapW-1:0]    row_start;
    ky = '0;
    for (int unsigned j = 1; j < KernelMax; j++) begin
      if (tap >= TapW'(j) * TapW'(kernel_w)) begin
        ky = KernelW'(j);
      end
    end
    row_start = TapW'(ky) * TapW'(kernel_w);
    return {ky, KernelW'(tap - row_start)};
  endfunction

  logic                                         next_valid_q;
  walk_next_t                                   next_q;
  walk_next_t                                   next_d;
  logic                                         next_accept;

  logic                                         walk_valid_q;
  walk_cmd_t                                    walk_cmd_q;
  walk_state_t                                  walk_q;
  walk_state_t                                  walk_d;
  logic                                         walk_advance;
  logic                                         walk_load;
  logic                                         walk_enable;

  logic                                         last_col;
  logic                                         last_row;
  logic                                         last_block;
  logic                                         last_kx;
  logic                                         last_ky;
  logic                                         stage_low;
  logic                                         pass_last;
  logic                                         pair_live;
  logic                                         last_step;

  logic        [ 2*KernelW-1:0]                 load_offset_y;
  logic        [ 2*KernelW-1:0]                 load_offset_x;
  logic signed [      PosW-1:0]                 load_base_y;
  logic signed [      PosW-1:0]                 load_base_x;
  logic signed [      PosW-1:0]                 stride_y;
  logic signed [      PosW-1:0]                 stride_x;
  logic signed [      PosW-1:0]                 dil_y;
  logic signed [      PosW-1:0]                 dil_x;

  logic        [    GroupW-1:0]                 step_group;
  logic        [ThresholdW-1:0]                 step_group_wide;
  logic        [           2:0][ThresholdW-1:0] ofs_multiple;
  logic        [           2:0][ThresholdW-1:0] ofs_threshold;
  logic        [           1:0]                 ofs_group;
  logic        [           1:0]                 ofs_group_mask;

  // next compute
  assign walk_cmd_ready_o = !next_valid_q;
  assign walk_busy_o = next_valid_q || walk_valid_q;
  assign next_accept = cmd_walk_valid_i && !next_valid_q;

  always_comb begin
    next_d.cmd.int4 = cmd_walk_i.int4;
    next_d.cmd.deform = (cmd_walk_i.op == OpDeform) && cmd_walk_i.deform_phase;
    next_d.cmd.mask_en = cmd_walk_i.mask_en;
    next_d.cmd.kernel_h = cmd_walk_i.kernel_h;
    next_d.cmd.kernel_w = cmd_walk_i.kernel_w;
    next_d.cmd.stride_h = cmd_walk_i.stride_h;
    next_d.cmd.stride_w = cmd_walk_i.stride_w;
    next_d.cmd.dil_h = cmd_walk_i.dil_h;
    next_d.cmd.dil_w = cmd_walk_i.dil_w;
    next_d.cmd.tile_w = cmd_walk_i.tile_w;
    next_d.cmd.tile_h = cmd_walk_i.tile_h;
    next_d.cmd.origin_y = cmd_walk_i.origin_y;
    next_d.cmd.origin_x = cmd_walk_i.origin_x;
    next_d.cmd.window_y = cmd_walk_i.window_y;
    next_d.cmd.window_x = cmd_walk_i.window_x;
    next_d.cmd.in_h = cmd_walk_i.in_h;
    next_d.cmd.in_w = cmd_walk_i.in_w;
    next_d.cmd.half_width = cmd_walk_i.half_width;
    next_d.cmd.plane = cmd_walk_i.plane;
    next_d.cmd.pad_value = cmd_walk_i.pad_value;
    next_d.cmd.a_buffer = cmd_walk_i.a_buffer;
    next_d.cmd.c_buffer = cmd_walk_i.c_buffer;
    next_d.cmd.c_first = cmd_walk_i.c_first;
    next_d.cmd.c_last = cmd_walk_i.c_last;
    next_d.cmd.a_last = cmd_walk_i.a_last;
    next_d.cmd.group_last = cmd_walk_i.group_last;
    next_d.cmd.pair = next_d.cmd.deform && cmd_walk_i.pair;
    next_d.cmd.int4_deform = next_d.cmd.deform && cmd_walk_i.int4;
    next_d.cmd.o_last = next_d.cmd.deform && cmd_walk_i.o_last;
    next_d.cmd.offset_groups_log2 = cmd_walk_i.offset_groups_log2;
    next_d.cmd.ofs_threshold = ofs_threshold;
    next_d.cmd.window_h = cmd_walk_i.window_h;
    next_d.cmd.window_w = cmd_walk_i.window_w;
    next_d.cmd.line_base = cmd_walk_i.line_base;
    next_d.cmd.line_row_stride = cmd_walk_i.line_row_stride;
    next_d.cmd.line_group_stride = cmd_walk_i.line_group_stride;
    next_d.first_group = cmd_walk_i.first_group;
    next_d.first_tap = cmd_walk_i.first_tap;
    next_d.blocks = cmd_walk_i.blocks;
    {next_d.ky, next_d.kx} = split_tap(cmd_walk_i.first_tap, cmd_walk_i.kernel_w);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      next_valid_q <= 1'b0;
    end else if (next_accept || walk_load) begin
      next_valid_q <= next_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_accept) begin
      next_q <= next_d;
    end
  end

  // pass and compute boundaries
  assign last_col = (walk_q.cols_left == '0);
  assign last_row = (walk_q.rows_left == '0);
  assign last_block = (walk_q.blocks_left == '0);
  assign last_kx = (walk_q.kx == walk_cmd_q.kernel_w - 1'b1);
  assign last_ky = (walk_q.ky == walk_cmd_q.kernel_h - 1'b1);

  // A deformable INT4 pixel takes two steps, the even group's first. A pair repeats every
  // pass from the replay memory for its second output-channel group.
  assign stage_low = walk_cmd_q.int4_deform && !walk_q.half;
  assign pass_last = last_col && last_row && !stage_low;
  assign pair_live = walk_cmd_q.pair && !walk_q.replay;
  assign last_step = pass_last && last_block && !pair_live;

  assign walk_advance = walk_valid_q && seq_agen_step_ready_i;
  assign walk_load = next_valid_q && (!walk_valid_q || (walk_advance && last_step));
  assign walk_enable = walk_advance || walk_load;

  // first position of a new compute
  assign load_offset_y = next_q.ky * next_q.cmd.dil_h;
  assign load_offset_x = next_q.kx * next_q.cmd.dil_w;
  assign load_base_y = next_q.cmd.origin_y + $signed(PosW'(load_offset_y));
  assign load_base_x = next_q.cmd.origin_x + $signed(PosW'(load_offset_x));

  assign stride_y = $signed(PosW'(walk_cmd_q.stride_h));
  assign stride_x = $signed(PosW'(walk_cmd_q.stride_w));
  assign dil_y = $signed(PosW'(walk_cmd_q.dil_h));
  assign dil_x = $signed(PosW'(walk_cmd_q.dil_w));

  // step walk: pixels in raster order, then the replay pass, then taps, then groups
  always_comb begin
    walk_d = walk_q;
    if (walk_load) begin
      walk_d.pos_y = load_base_y;
      walk_d.pos_x = load_base_x;
      walk_d.base_y = load_base_y;
      walk_d.base_x = load_base_x;
      walk_d.cols_left = next_q.cmd.tile_w - 1'b1;
      walk_d.rows_left = next_q.cmd.tile_h - 1'b1;
      walk_d.blocks_left = next_q.blocks - 1'b1;
      walk_d.pixel = '0;
      walk_d.ky = next_q.ky;
      walk_d.kx = next_q.kx;
      walk_d.tap = next_q.first_tap;
      walk_d.group = next_q.first_group;
      walk_d.pass_start = 1'b1;
      walk_d.first_block = 1'b1;
      walk_d.replay = 1'b0;
      walk_d.half = 1'b0;
    end else if (stage_low) begin
      walk_d.half = 1'b1;
    end else if (!last_col) begin
      walk_d.half = 1'b0;
      walk_d.pass_start = 1'b0;
      walk_d.cols_left = walk_q.cols_left - 1'b1;
      walk_d.pixel = walk_q.pixel + 1'b1;
      walk_d.pos_x = walk_q.pos_x + stride_x;
    end else if (!last_row) begin
      walk_d.half = 1'b0;
      walk_d.pass_start = 1'b0;
      walk_d.cols_left = walk_cmd_q.tile_w - 1'b1;
      walk_d.rows_left = walk_q.rows_left - 1'b1;
      walk_d.pixel = walk_q.pixel + 1'b1;
      walk_d.pos_x = walk_q.base_x;
      walk_d.pos_y = walk_q.pos_y + stride_y;
    end else if (pair_live) begin
      walk_d.half = 1'b0;
      walk_d.pass_start = 1'b1;
      walk_d.replay = 1'b1;
      walk_d.cols_left = walk_cmd_q.tile_w - 1'b1;
      walk_d.rows_left = walk_cmd_q.tile_h - 1'b1;
      walk_d.pixel = '0;
      walk_d.pos_x = walk_q.base_x;
      walk_d.pos_y = walk_q.base_y;
    end else begin
      walk_d.half = 1'b0;
      walk_d.pass_start = 1'b1;
      walk_d.replay = 1'b0;
      walk_d.cols_left = walk_cmd_q.tile_w - 1'b1;
      walk_d.rows_left = walk_cmd_q.tile_h - 1'b1;
      walk_d.blocks_left = walk_q.blocks_left - 1'b1;
      walk_d.pixel = '0;
      walk_d.first_block = 1'b0;
      if (!last_kx) begin
        walk_d.kx = walk_q.kx + 1'b1;
        walk_d.tap = walk_q.tap + 1'b1;
        walk_d.base_x = walk_q.base_x + dil_x;
      end else begin
        walk_d.kx = '0;
        walk_d.base_x = walk_cmd_q.origin_x;
        if (!last_ky) begin
          walk_d.ky = walk_q.ky + 1'b1;
          walk_d.tap = walk_q.tap + 1'b1;
          walk_d.base_y = walk_q.base_y + dil_y;
        end else begin
          walk_d.ky = '0;
          walk_d.tap = '0;
          walk_d.base_y = walk_cmd_q.origin_y;
          walk_d.group = walk_q.group + (walk_cmd_q.int4 ? GroupW'(2) : GroupW'(1));
        end
      end
      walk_d.pos_x = walk_d.base_x;
      walk_d.pos_y = walk_d.base_y;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      walk_valid_q <= 1'b0;
    end else if (walk_enable) begin
      walk_valid_q <= walk_load || !last_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_load) begin
      walk_cmd_q <= next_q.cmd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else if (walk_enable) begin
      walk_q <= walk_d;
    end
  end

  // The odd step of a deformable INT4 pixel names the odd group, which the even first group
  // of an INT4 block leaves free in bit 0.
  assign step_group = walk_q.group | GroupW'(walk_q.half);

  // Steps count channel groups from the start of their slice, so the multiples of the offset
  // group size are moved down by the slice's first group when a COMPUTE is taken.
  assign ofs_multiple[0] = ThresholdW'(cmd_walk_i.ofs_group_size);
  assign ofs_multiple[1] = ThresholdW'({cmd_walk_i.ofs_group_size, 1'b0});
  assign ofs_multiple[2] = ofs_multiple[0] + ofs_multiple[1];

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      if (ofs_multiple[k] > ThresholdW'(cmd_walk_i.slice_first_group)) begin
        ofs_threshold[k] = ofs_multiple[k] - ThresholdW'(cmd_walk_i.slice_first_group);
      end else begin
        ofs_threshold[k] = '0;
      end
    end
  end

  // offset group of the step's channel group, by comparison with its multiples
  assign step_group_wide = ThresholdW'(step_group);
  assign ofs_group_mask = {walk_cmd_q.offset_groups_log2[1], walk_cmd_q.offset_groups_log2 != 2'd0};
  assign ofs_group = ofs_group_mask & (2'(step_group_wide >= walk_cmd_q.ofs_threshold[0])
      + 2'(step_group_wide >= walk_cmd_q.ofs_threshold[1])
      + 2'(step_group_wide >= walk_cmd_q.ofs_threshold[2]));

  // step out
  assign seq_agen_step_valid_o = walk_valid_q;

  always_comb begin
    seq_agen_step_o.tag.pixel = walk_q.pixel;
    seq_agen_step_o.tag.c_buffer = walk_cmd_q.c_buffer ^ walk_q.replay;
    seq_agen_step_o.tag.pass_start = walk_q.pass_start && !stage_low;
    seq_agen_step_o.tag.first_pass = walk_q.first_block && walk_cmd_q.c_first && !stage_low;
    seq_agen_step_o.tag.c_done = pass_last && last_block && walk_cmd_q.c_last;
    seq_agen_step_o.tag.a_done = last_step && walk_cmd_q.a_last;
    seq_agen_step_o.tag.a_buffer = walk_cmd_q.a_buffer;
    seq_agen_step_o.tag.instr_last = last_step;
    seq_agen_step_o.tag.stage_low = stage_low;
    seq_agen_step_o.tag.replay = walk_q.replay;
    seq_agen_step_o.tag.replay_write = pair_live;
    seq_agen_step_o.tag.acc_map_low = walk_cmd_q.int4_deform;
    seq_agen_step_o.tag.attn = 1'b0;
    seq_agen_step_o.tag.point_last = 1'b0;
    seq_agen_step_o.tag.roi = 1'b0;
    seq_agen_step_o.tag.query_last_point = '0;
    seq_agen_step_o.pos_y = walk_q.pos_y;
    seq_agen_step_o.pos_x = walk_q.pos_x;
    seq_agen_step_o.group = step_group;
    seq_agen_step_o.tap = walk_q.tap;
    seq_agen_step_o.int4 = walk_cmd_q.int4;
    seq_agen_step_o.deform = walk_cmd_q.deform;
    seq_agen_step_o.mask_en = walk_cmd_q.mask_en;
    seq_agen_step_o.window_y = walk_cmd_q.window_y;
    seq_agen_step_o.window_x = walk_cmd_q.window_x;
    seq_agen_step_o.in_h = walk_cmd_q.in_h;
    seq_agen_step_o.in_w = walk_cmd_q.in_w;
    seq_agen_step_o.half_width = walk_cmd_q.half_width;
    seq_agen_step_o.plane = walk_cmd_q.plane;
    seq_agen_step_o.pad_value = walk_cmd_q.pad_value;
    seq_agen_step_o.second_absent = walk_cmd_q.int4 && (walk_q.group == walk_cmd_q.group_last)
        && (!walk_cmd_q.deform || walk_q.half);
  end

  always_comb begin
    seq_agen_deform_o.offset_groups_log2 = walk_cmd_q.offset_groups_log2;
    seq_agen_deform_o.ofs_group = ofs_group;
    seq_agen_deform_o.o_done = last_step && walk_cmd_q.o_last;
    seq_agen_deform_o.window_h = walk_cmd_q.window_h;
    seq_agen_deform_o.window_w = walk_cmd_q.window_w;
    seq_agen_deform_o.in_base = walk_cmd_q.line_base;
    seq_agen_deform_o.in_row_stride = walk_cmd_q.line_row_stride;
    seq_agen_deform_o.in_group_stride = walk_cmd_q.line_group_stride;
  end

  // the feeder takes the weight fields, and attention computes go elsewhere
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
    cmd_walk_i.w_buffer,
    cmd_walk_i.group_odd,
    cmd_walk_i.level_entry,
    cmd_walk_i.level,
    cmd_walk_i.levels_last,
    cmd_walk_i.points_last,
    cmd_walk_i.o_half,
    cmd_walk_i.a_unused,
    cmd_walk_i.ref_word
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
