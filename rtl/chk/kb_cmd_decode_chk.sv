module kb_cmd_decode_chk
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    // a checker reads only some fields of its wide ports
    // verilator lint_off UNUSEDSIGNAL
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     cmd_all_clear_i,
    input logic                     decode_walk_valid_o,
    input kb_layer_t                decode_walk_layer_o,
    input logic                     walk_decode_ready_i,
    input logic                     fetch_decode_valid_i,
    input kb_desc_t                 fetch_decode_desc_i,
    input logic                     decode_fetch_ready_o,
    input logic                     fetch_decode_table_valid_i,
    input logic      [AxiDataW-1:0] fetch_decode_table_data_i,
    input logic                     decode_idle,
    input logic                     decode_check,
    input logic                     decode_table,
    input logic                     layer_valid_q,
    input logic                     decode_codebook_wait
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned AreaMax = 1024;
  localparam int unsigned HalfWords = 256;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilator lint_off UNUSEDSIGNAL
  kb_layer_t layer;
  logic      attn_valid;
  logic      roi_valid;
  int        area_before    [AttnLevels];
  int        area_total;
  int        record_words;
  logic      bases_match;
  logic      windows_inside;
  // verilator lint_on UNUSEDSIGNAL

  assign layer = decode_walk_layer_o;
  assign attn_valid = decode_walk_valid_o && layer.attn && (layer.error == ErrNone);
  assign roi_valid = decode_walk_valid_o && layer.roi && (layer.error == ErrNone);

  // reference figures of an accepted attention layer, from its decoded fields
  always_comb begin
    area_total = 0;
    bases_match = 1'b1;
    windows_inside = 1'b1;
    for (int l = 0; l < AttnLevels; l++) begin
      // verilator lint_off UNUSEDSIGNAL
      kb_level_t level;
      // verilator lint_on UNUSEDSIGNAL
      logic [AxiAddrW-1:0] window_base;
      level = layer.levels[l];
      window_base = '0;
      area_before[l] = area_total;
      if (layer.level_live[l]) begin
        area_total += ((int'(level.window_h) + 1) / 2) * int'(level.half_width);
        window_base = AxiAddrW'({
          level.line_base + LineAddrW'(level.window_x)
            + LineAddrW'(level.window_y) * LineAddrW'(level.line_row_stride),
          4'b0
        });
        bases_match &= (layer.level_window_base[l] == window_base)
            && (int'(level.spad_base) == area_before[l]);
        windows_inside &= (int'(level.window_x) + int'(level.window_w) <= int'(level.width))
            && (int'(level.window_y) + int'(level.window_h) <= int'(level.height))
            && (level.window_w != '0) && (level.window_h != '0)
            && (int'(level.half_width) == (int'(level.window_w) + 1) / 2);
      end
    end
  end

  assign record_words = (int'(layer.tile_w) * int'(layer.level_points) + 1) / 2
      + (int'(layer.tile_w) + 3) / 4;

  // The ready follows the state alone: high in idle with no layer held, low otherwise. The
  // decoder leaves idle only on a handshake, and the check step copies the descriptor of that
  // handshake, unchanged since.
  logic take;

  assign take = fetch_decode_valid_i && decode_fetch_ready_o;

  a_ready_in_idle :
  assert property (decode_fetch_ready_o == (decode_idle && !layer_valid_q));

  a_idle_left_on_take :
  assert property (decode_idle && !take && !cmd_all_clear_i |=> decode_idle);

  a_check_after_take :
  assert property (decode_check |-> $past(take && !cmd_all_clear_i));

  a_check_desc_stable :
  assert property (decode_check |-> $stable(fetch_decode_desc_i));

  // a descriptor offered to a busy decoder and withdrawn before a handshake
  c_valid_withdrawn :
  cover property (fetch_decode_valid_i && !decode_fetch_ready_o && !cmd_all_clear_i
      ##1 !fetch_decode_valid_i);

  // a table or codebook beat comes only while the decoder waits for it
  a_table_beat_expected :
  assert property (fetch_decode_table_valid_i |-> decode_table || decode_codebook_wait);

  // an offered layer stays, unchanged, until the walker takes it or a clear drops it
  a_layer_held :
  assert property (decode_walk_valid_o && !walk_decode_ready_i && !cmd_all_clear_i |=>
      decode_walk_valid_o && $stable(
      decode_walk_layer_o
  ));

  // rules of other modes never name an attention layer
  a_attn_codes :
  assert property (decode_walk_valid_o && layer.attn |-> !(layer.error inside {ErrKernel, ErrStride,
      ErrDilation, ErrChannels, ErrWeightWidth, ErrOffsetGroups, ErrPool, ErrOutputMode,
      ErrDeformLayout, ErrDeformPad, ErrTileFit, ErrRoiField, ErrRoiShape, ErrRoiLayout,
      ErrRoiRecord}));

  a_attn_codes_only :
  assert property (decode_walk_valid_o && !layer.attn |-> !(layer.error inside {ErrAttnField,
      ErrAttnShape, ErrAttnChannels, ErrAttnLayout, ErrAttnWindow, ErrAttnWindowFit,
      ErrAttnRecords}));

  // An ROI layer fails only the rules that read it. The pooling, offset and weight rules are
  // reached by no ROI layer, because a field that they read is zero by an earlier ROI rule,
  // and neither is the codebook alignment, which the codebook mode rule comes before.
  a_roi_codes :
  assert property (decode_walk_valid_o && layer.roi |-> layer.error inside {ErrNone, ErrReserved,
      ErrCodebookField, ErrCodebookWidth, ErrCodebookMode, ErrRoiField, ErrRoiShape, ErrSize,
      ErrTileShape, ErrClip, ErrAlign, ErrRoiLayout});

  a_roi_codes_only :
  assert property (decode_walk_valid_o && !layer.roi |-> !(layer.error inside {ErrRoiField,
      ErrRoiShape, ErrRoiLayout, ErrRoiRecord}));

  // an accepted ROI layer is one the block can run
  a_roi_shape :
  assert property (roi_valid |-> (layer.op == OpRoi) && !layer.attn
      && (layer.roi_samples_log2 != 2'd3) && (layer.out_w != '0)
      && (layer.out_w <= DimW'(RoiOutWMax)) && (layer.out_h != '0)
      && (layer.out_h <= DimW'(RoiOutHMax)) && (layer.tile_w == 8'(layer.out_w))
      && (layer.tile_h != '0) && (int'(layer.tile_h) * int'(layer.out_w) <= TilePixels)
      && (layer.in_w != '0) && (layer.in_h != '0)
      && (int'(layer.og_last) == int'(layer.roi_groups_last) / 2));

  a_roi_map :
  assert property (roi_valid |-> (layer.levels[0].width == layer.in_w)
      && (layer.levels[0].height == layer.in_h)
      && ({layer.levels[0].line_base, 4'b0} == layer.in_base)
      && ({layer.levels[0].line_row_stride, 4'b0} == layer.in_row_stride)
      && ({layer.levels[0].line_group_stride, 4'b0} == layer.in_group_stride)
      && (layer.in_pixel_stride == 32'd16) && (layer.ofs_base[4:0] == '0)
      && (layer.level_live == '0));

  a_roi_steps :
  assert property (roi_valid |-> (layer.out_row_step
      == AxiAddrW'(layer.tile_h) * AxiAddrW'(layer.out_row_stride)));

  // an accepted attention layer is one the block can run
  a_attn_shape :
  assert property (attn_valid |-> (int'(layer.level_points)
      == (int'(layer.levels_last) + 1) * (int'(layer.points_last) + 1))
      && (layer.tile_h == 8'd1) && (layer.tile_w != '0) && (layer.tile_w <= 8'(TilePixels)));

  a_attn_windows :
  assert property (attn_valid |-> windows_inside && (area_total <= AreaMax));

  a_attn_bases :
  assert property (attn_valid |-> bases_match);

  a_attn_records :
  assert property (attn_valid |-> (record_words <= HalfWords)
      && (int'(layer.ref_word) == (int'(layer.tile_w) * int'(layer.level_points) + 1) / 2)
      && (int'(layer.rec_tile_step) == 8 * int'(layer.tile_w) * int'(layer.level_points)));

  a_attn_last_tile :
  assert property (attn_valid |-> (layer.tile_last_w != '0) && (layer.tile_last_w <= layer.tile_w)
      && ((int'(layer.out_w) - int'(layer.tile_last_w)) % int'(layer.tile_w) == 0)
      && (int'(layer.ref_word_last) == (int'(layer.tile_last_w) * int'(layer.level_points) + 1) / 2)
      && (int'(layer.rec_last_step) == 8 * int'(layer.tile_last_w) * int'(layer.level_points))
      && (int'(layer.rec_row_step) == 8 * int'(layer.out_w) * int'(layer.level_points)));

  c_attn_accepted :
  cover property (attn_valid && walk_decode_ready_i);

  c_attn_refused :
  cover property (decode_walk_valid_o && layer.attn && (layer.error != ErrNone));

  c_roi_accepted :
  cover property (roi_valid && walk_decode_ready_i);

  c_roi_refused :
  cover property (decode_walk_valid_o && layer.roi && (layer.error != ErrNone));

  // Codebook rules, from the descriptor as the decoder took it. They follow the opcode and
  // reserved-bit rules and come before every other rule, in their own order.
  // verilator lint_off UNUSEDSIGNAL
  kb_desc_t           taken_q;
  // verilator lint_on UNUSEDSIGNAL
  logic               codebook_used;
  logic               codebook_read;
  logic         [3:0] codebook_fails;
  kb_err_e            codebook_code;
  logic               codebook_wait_q;
  kb_codebook_t       codebook_beat_q;

  always_ff @(posedge clk_i) begin
    if (fetch_decode_valid_i && decode_fetch_ready_o) begin
      taken_q <= fetch_decode_desc_i;
    end
  end

  assign codebook_used = taken_q.ctrl.codebook inside {CodebookIndex4, CodebookIndex2};
  assign codebook_read = codebook_used && (taken_q.ctrl.opcode inside {OpConv, OpDwConv,
      OpDeform, OpMatmul});
  assign codebook_fails = {
    codebook_used && (taken_q.codebook_base_lo[3:0] != '0),
    codebook_used && (taken_q.ctrl.opcode inside {OpAttn, OpRoi}),
    codebook_used && taken_q.ctrl.wgt_int4,
    taken_q.ctrl.codebook == 2'd3
  };

  always_comb begin
    codebook_code = ErrNone;
    if (codebook_fails[0]) begin
      codebook_code = ErrCodebookField;
    end else if (codebook_fails[1]) begin
      codebook_code = ErrCodebookWidth;
    end else if (codebook_fails[2]) begin
      codebook_code = ErrCodebookMode;
    end else if (codebook_fails[3]) begin
      codebook_code = ErrCodebookAlign;
    end
  end

  // the beat that answers the codebook read of the descriptor taken last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codebook_wait_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      codebook_wait_q <= 1'b0;
    end else if (fetch_decode_valid_i && decode_fetch_ready_o) begin
      codebook_wait_q <= 1'b1;
    end else if (fetch_decode_table_valid_i) begin
      codebook_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (codebook_wait_q && fetch_decode_table_valid_i) begin
      codebook_beat_q <= kb_codebook_t'(fetch_decode_table_data_i);
    end
  end

  a_codebook_order :
  assert property (decode_walk_valid_o && !(layer.error inside {ErrOpcode, ErrReserved})
      && (codebook_code != ErrNone) |-> layer.error == codebook_code);

  a_codebook_codes_only :
  assert property (decode_walk_valid_o && (codebook_code == ErrNone)
      |-> !(layer.error inside {ErrCodebookField, ErrCodebookWidth, ErrCodebookMode,
      ErrCodebookAlign}));

  a_codebook_layer :
  assert property (decode_walk_valid_o && (layer.error == ErrNone)
      |-> (layer.codebook == (codebook_read ? taken_q.ctrl.codebook : CodebookPlain))
      && (!codebook_read || (layer.codebook_table == codebook_beat_q)));

  c_codebook_accepted :
  cover property (decode_walk_valid_o && walk_decode_ready_i && (layer.error == ErrNone)
      && (layer.codebook != CodebookPlain));

  c_codebook_refused :
  cover property (decode_walk_valid_o && (layer.error inside {ErrCodebookField, ErrCodebookWidth,
      ErrCodebookMode, ErrCodebookAlign}));

endmodule
