module kb_cmd_walker
  import kb_pkg::*;
  import kb_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cmd_all_clear_i,
    input  logic                            host_cmd_enable_i,
    input  logic                            decode_walk_valid_i,
    input  kb_layer_t                       decode_walk_layer_i,
    output logic                            walk_decode_ready_o,
    input  logic                            sched_walk_run_i,
    input  logic                            sched_walk_idle_i,
    input  logic                            sched_walk_room_i,
    output logic                            walk_sched_start_o,
    output logic                            walk_sched_irq_en_o,
    output logic                            walk_sched_error_o,
    output kb_err_e                         walk_sched_error_code_o,
    output logic          [LoadClasses-1:0] walk_sched_load_valid_o,
    output kb_load_t                        walk_sched_load_o,
    input  logic          [LoadClasses-1:0] sched_walk_load_ready_i,
    output logic                            walk_sched_compute_valid_o,
    output kb_compute_t                     walk_sched_compute_o,
    input  logic                            sched_walk_compute_ready_i,
    output logic                            walk_sched_post_valid_o,
    output kb_post_t                        walk_sched_post_o,
    input  logic                            sched_walk_post_ready_i,
    output logic                            walk_sched_store_valid_o,
    output kb_cmd_store_t                   walk_sched_store_o,
    input  logic                            sched_walk_store_ready_i,
    output logic                            walk_busy_o
);

  localparam int unsigned CoordW = 16;
  localparam int unsigned ElemBytes = 16;
  localparam int unsigned ParBytes = 256;
  localparam int unsigned BlockShift = 9;
  localparam int unsigned DwBlockShift = 4;
  localparam int unsigned BlockElemShift = 5;

  typedef enum logic [3:0] {
    WIdle,
    WTileSize,
    WTileReach,
    WTileWindow,
    WTileBase,
    WLoadPar,
    WLoadAct,
    WChunk,
    WLoadWgt,
    WCompute,
    WPost,
    WStore,
    WNextTile,
    WError
  } state_e;

  typedef logic signed [CoordW-1:0] coord_t;

  state_e                           state_q;
  kb_layer_t                        layer_q;

  // tile position and window
  logic           [       DimW-1:0] ox0_q;
  logic           [       DimW-1:0] oy0_q;
  logic           [            7:0] tile_w_q;
  logic           [            7:0] tile_h_q;
  logic                             tile_last_x_q;
  logic                             tile_last_y_q;
  coord_t                           origin_x_q;
  coord_t                           origin_y_q;
  coord_t                           reach_x_q;
  coord_t                           reach_y_q;
  coord_t                           window_x_q;
  coord_t                           window_y_q;
  logic           [           15:0] cols_q;
  logic           [           15:0] rows_q;
  logic           [   AxiAddrW-1:0] col_run_q;
  logic           [   AxiAddrW-1:0] row_run_q;
  logic           [   AxiAddrW-1:0] out_col_run_q;
  logic           [   AxiAddrW-1:0] out_row_run_q;
  logic           [   AxiAddrW-1:0] tile_in_base_q;

  // output-channel group, slice and chunk
  logic           [        OgW-1:0] og_q;
  logic           [   AxiAddrW-1:0] store_base_q;
  logic           [   AxiAddrW-1:0] par_addr_q;
  logic           [   AxiAddrW-1:0] wgt_addr_q;
  logic           [GroupCountW-1:0] slice_q;
  logic           [   AxiAddrW-1:0] act_base_q;
  logic           [BlockCountW-1:0] blocks_left_q;
  logic           [GroupCountW-1:0] chunk_group_q;
  logic           [       TapW-1:0] chunk_tap_q;
  logic                             chunk_first_q;
  logic                             chunk_last_q;
  logic           [     ChunkW-1:0] chunk_size_q;
  logic                             chunk_odd_q;

  // buffer tokens
  logic                             a_next_q;
  logic                             a_cur_q;
  logic                             w_next_q;
  logic                             w_cur_q;
  logic                             p_next_q;
  logic                             p_cur_q;
  logic                             c_next_q;

  // derived per step
  logic                             is_dw;
  logic                             dw_og_single;
  logic                             dw_slice_final;
  logic           [       ChunkW:0] dw_units;
  logic                             slice_final;
  logic                             a_release;
  logic                             og_final;
  logic                             act_needed;
  kb_chunk_plan_t                   plan;
  logic           [     ChunkW-1:0] chunk_size;
  logic                             chunk_last;
  logic           [         TapW:0] tap_sum;
  logic                             tap_wrap;
  logic           [GroupCountW-1:0] slice_groups;
  logic           [            1:0] og_groups;
  logic           [            4:0] og_last_bytes;
  logic           [       DimW-1:0] out_left_w;
  logic           [       DimW-1:0] out_left_h;
  coord_t                           last_x;
  coord_t                           last_y;
  coord_t                           image_last_x;
  coord_t                           image_last_y;
  logic           [            7:0] store_w;
  logic           [            7:0] store_h;

  // handshakes
  logic                             start;
  logic                             report;
  logic                             par_taken;
  logic                             act_taken;
  logic                             wgt_taken;
  logic                             compute_taken;
  logic                             post_taken;
  logic                             store_taken;

  assign og_final = (og_q == layer_q.og_last);
  assign act_needed = is_dw || (layer_q.slice_last != '0) || (og_q == '0);

  // A depthwise output-channel group reads only its own two input groups, so every group
  // loads its own window, as one slice or as one slice per input group.
  assign is_dw = (layer_q.op == OpDwConv);
  assign dw_og_single = og_final && layer_q.last_og_single;
  assign dw_slice_final = dw_og_single || (layer_q.slice_groups != GroupCountW'(1)) || slice_q[0];
  assign slice_final = is_dw ? dw_slice_final : (slice_q == layer_q.slice_last);
  assign a_release = chunk_last_q && (is_dw || (layer_q.slice_last != '0) || og_final);

  always_comb begin
    if (is_dw) begin
      plan = dw_og_single ? layer_q.last_plan : layer_q.full_plan;
      slice_groups = dw_og_single ? layer_q.last_slice_groups : layer_q.slice_groups;
    end else begin
      plan = slice_final ? layer_q.last_plan : layer_q.full_plan;
      slice_groups = slice_final ? layer_q.last_slice_groups : layer_q.slice_groups;
    end
  end

  assign og_groups = (og_final && layer_q.last_og_single) ? 2'd1 : 2'd2;
  assign og_last_bytes = og_final ? layer_q.out_last_bytes : 5'(ElemBytes);
  assign store_w = tile_w_q >> layer_q.pool_x;
  assign store_h = tile_h_q >> layer_q.pool_y;

  // chunk split
  assign chunk_last = (blocks_left_q <= BlockCountW'(plan.chunk_blocks));
  assign chunk_size = chunk_last ? ChunkW'(blocks_left_q) : plan.chunk_blocks;
  assign tap_sum = {1'b0, chunk_tap_q} + {1'b0, plan.chunk_taps};
  assign tap_wrap = (tap_sum >= {1'b0, layer_q.taps});
  assign dw_units = {1'b0, chunk_size_q} + (ChunkW + 1)'(wgt_addr_q[DwBlockShift]);

  // tile edges
  assign out_left_w = layer_q.out_w - ox0_q;
  assign out_left_h = layer_q.out_h - oy0_q;
  assign last_x = origin_x_q + reach_x_q;
  assign last_y = origin_y_q + reach_y_q;
  assign image_last_x = coord_t'(layer_q.in_w) - 1'b1;
  assign image_last_y = coord_t'(layer_q.in_h) - 1'b1;

  // layer start, or its decode error once every earlier layer has completed
  assign report = (state_q == WIdle) && decode_walk_valid_i && sched_walk_run_i
      && host_cmd_enable_i && sched_walk_idle_i && (decode_walk_layer_i.error != ErrNone);
  assign start = (state_q == WIdle) && decode_walk_valid_i && sched_walk_run_i
      && host_cmd_enable_i && (decode_walk_layer_i.error == ErrNone) && sched_walk_room_i
      && (sched_walk_idle_i || !decode_walk_layer_i.fence);

  assign walk_decode_ready_o = start;
  assign walk_sched_start_o = start;
  assign walk_sched_irq_en_o = decode_walk_layer_i.irq_en;
  assign walk_sched_error_o = report;
  assign walk_sched_error_code_o = decode_walk_layer_i.error;

  assign par_taken = (state_q == WLoadPar) && sched_walk_load_ready_i[LoadPof];
  assign act_taken = (state_q == WLoadAct) && sched_walk_load_ready_i[LoadAct];
  assign wgt_taken = (state_q == WLoadWgt) && sched_walk_load_ready_i[LoadWgt];
  assign compute_taken = (state_q == WCompute) && sched_walk_compute_ready_i;
  assign post_taken = (state_q == WPost) && sched_walk_post_ready_i;
  assign store_taken = (state_q == WStore) && sched_walk_store_ready_i;

  // loop nest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WIdle;
    end else if (cmd_all_clear_i) begin
      state_q <= WIdle;
    end else begin
      unique case (state_q)
        WIdle: begin
          if (report) begin
            state_q <= WError;
          end else if (start) begin
            state_q <= WTileSize;
          end
        end
        WTileSize:   state_q <= WTileReach;
        WTileReach:  state_q <= WTileWindow;
        WTileWindow: state_q <= WTileBase;
        WTileBase:   state_q <= WLoadPar;
        WLoadPar: begin
          if (par_taken) begin
            state_q <= act_needed ? WLoadAct : WChunk;
          end
        end
        WLoadAct: begin
          if (act_taken) begin
            state_q <= WChunk;
          end
        end
        WChunk: state_q <= WLoadWgt;
        WLoadWgt: begin
          if (wgt_taken) begin
            state_q <= WCompute;
          end
        end
        WCompute: begin
          if (compute_taken) begin
            if (!chunk_last_q) begin
              state_q <= WChunk;
            end else if (!slice_final) begin
              state_q <= WLoadAct;
            end else begin
              state_q <= WPost;
            end
          end
        end
        WPost: begin
          if (post_taken) begin
            state_q <= WStore;
          end
        end
        WStore: begin
          if (store_taken) begin
            state_q <= og_final ? WNextTile : WLoadPar;
          end
        end
        WNextTile: state_q <= (tile_last_x_q && tile_last_y_q) ? WIdle : WTileSize;
        WError:    state_q <= WError;
        default:   state_q <= WIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      layer_q <= decode_walk_layer_i;
    end
  end

  // tile origin, kept as running sums so no stride is multiplied per tile
  always_ff @(posedge clk_i) begin
    if (start) begin
      ox0_q         <= '0;
      oy0_q         <= '0;
      origin_x_q    <= -coord_t'(decode_walk_layer_i.pad_left);
      origin_y_q    <= -coord_t'(decode_walk_layer_i.pad_top);
      col_run_q     <= -decode_walk_layer_i.pad_col_offset;
      row_run_q     <= -decode_walk_layer_i.pad_row_offset;
      out_col_run_q <= '0;
      out_row_run_q <= '0;
    end else if ((state_q == WNextTile) && !tile_last_x_q) begin
      ox0_q         <= ox0_q + DimW'(layer_q.tile_w);
      origin_x_q    <= origin_x_q + (coord_t'(layer_q.tile_w) <<< (layer_q.stride_w == 2'd2));
      col_run_q     <= col_run_q + layer_q.tile_col_step;
      out_col_run_q <= out_col_run_q + layer_q.out_col_step;
    end else if (state_q == WNextTile) begin
      ox0_q         <= '0;
      oy0_q         <= oy0_q + DimW'(layer_q.tile_h);
      origin_x_q    <= -coord_t'(layer_q.pad_left);
      origin_y_q    <= origin_y_q + (coord_t'(layer_q.tile_h) <<< (layer_q.stride_h == 2'd2));
      col_run_q     <= -layer_q.pad_col_offset;
      row_run_q     <= row_run_q + layer_q.tile_row_step;
      out_col_run_q <= '0;
      out_row_run_q <= out_row_run_q + layer_q.out_row_step;
    end
  end

  // tile size, clipped at the right and bottom edges
  always_ff @(posedge clk_i) begin
    if (state_q == WTileSize) begin
      tile_last_x_q <= (out_left_w <= DimW'(layer_q.tile_w));
      tile_last_y_q <= (out_left_h <= DimW'(layer_q.tile_h));
      tile_w_q      <= (out_left_w <= DimW'(layer_q.tile_w)) ? out_left_w[7:0] : layer_q.tile_w;
      tile_h_q      <= (out_left_h <= DimW'(layer_q.tile_h)) ? out_left_h[7:0] : layer_q.tile_h;
    end
  end

  // input window of the tile
  always_ff @(posedge clk_i) begin
    if (state_q == WTileReach) begin
      reach_x_q  <= ((coord_t'(tile_w_q) - 1'b1) <<< (layer_q.stride_w == 2'd2))
          + coord_t'(layer_q.reach_w);
      reach_y_q  <= ((coord_t'(tile_h_q) - 1'b1) <<< (layer_q.stride_h == 2'd2))
          + coord_t'(layer_q.reach_h);
      window_x_q <= (origin_x_q < 0) ? '0 : origin_x_q;
      window_y_q <= (origin_y_q < 0) ? '0 : origin_y_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WTileWindow) begin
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

  // tile base addresses, one addition per cycle
  always_ff @(posedge clk_i) begin
    if (state_q == WTileWindow) begin
      tile_in_base_q <= layer_q.in_base + ((origin_x_q < 0) ? '0 : col_run_q);
    end else if (state_q == WTileBase) begin
      tile_in_base_q <= tile_in_base_q + ((origin_y_q < 0) ? '0 : row_run_q);
    end
  end

  // output-channel groups of the tile
  always_ff @(posedge clk_i) begin
    if (state_q == WTileWindow) begin
      og_q         <= '0;
      store_base_q <= layer_q.out_base + out_col_run_q;
      par_addr_q   <= layer_q.par_base;
      wgt_addr_q   <= layer_q.wgt_base;
    end else if (state_q == WTileBase) begin
      store_base_q <= store_base_q + out_row_run_q;
    end else if (store_taken) begin
      og_q         <= og_q + 1'b1;
      store_base_q <= store_base_q + AxiAddrW'({layer_q.out_group_stride, 1'b0});
      par_addr_q   <= par_addr_q + AxiAddrW'(ParBytes);
    end else if (wgt_taken) begin
      wgt_addr_q <= wgt_addr_q + (AxiAddrW'(chunk_size_q) << (is_dw ? DwBlockShift : BlockShift));
    end
  end

  always_ff @(posedge clk_i) begin
    if (wgt_taken) begin
      chunk_odd_q <= is_dw && wgt_addr_q[DwBlockShift];
    end
  end

  // slices, then chunks of each slice
  always_ff @(posedge clk_i) begin
    if (par_taken) begin
      slice_q <= '0;
      if (!is_dw || (og_q == '0)) begin
        act_base_q <= tile_in_base_q;
      end
    end else if (compute_taken && chunk_last_q && (is_dw || !slice_final)) begin
      slice_q    <= slice_q + 1'b1;
      act_base_q <= act_base_q + layer_q.slice_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_taken || (compute_taken && chunk_last_q)) begin
      chunk_first_q <= 1'b1;
      chunk_group_q <= '0;
      chunk_tap_q   <= '0;
    end else if (compute_taken) begin
      chunk_first_q <= 1'b0;
      chunk_tap_q <= tap_wrap ? TapW'(tap_sum - {1'b0, layer_q.taps}) : TapW'(tap_sum);
      chunk_group_q <= chunk_group_q + GroupCountW'(plan.chunk_groups)
          + (tap_wrap ? (layer_q.int4 ? GroupCountW'(2) : GroupCountW'(1)) : '0);
    end
  end

  // the single slice reuses the window of the first output-channel group
  always_ff @(posedge clk_i) begin
    if (act_taken) begin
      blocks_left_q <= plan.blocks;
    end else if (par_taken && !act_needed) begin
      blocks_left_q <= layer_q.last_plan.blocks;
    end else if (state_q == WChunk) begin
      chunk_size_q  <= chunk_size;
      chunk_last_q  <= chunk_last;
      blocks_left_q <= blocks_left_q - BlockCountW'(chunk_size);
    end
  end

  // buffer alternation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_next_q <= 1'b0;
      a_cur_q  <= 1'b0;
      w_next_q <= 1'b0;
      w_cur_q  <= 1'b0;
      p_next_q <= 1'b0;
      p_cur_q  <= 1'b0;
      c_next_q <= 1'b0;
    end else if (cmd_all_clear_i) begin
      a_next_q <= 1'b0;
      a_cur_q  <= 1'b0;
      w_next_q <= 1'b0;
      w_cur_q  <= 1'b0;
      p_next_q <= 1'b0;
      p_cur_q  <= 1'b0;
      c_next_q <= 1'b0;
    end else begin
      if (act_taken) begin
        a_cur_q  <= a_next_q;
        a_next_q <= !a_next_q;
      end
      if (wgt_taken) begin
        w_cur_q  <= w_next_q;
        w_next_q <= !w_next_q;
      end
      if (par_taken) begin
        p_cur_q  <= p_next_q;
        p_next_q <= !p_next_q;
      end
      if (store_taken) begin
        c_next_q <= !c_next_q;
      end
    end
  end

  // load instructions
  always_comb begin
    walk_sched_load_valid_o = '0;
    walk_sched_load_o       = '0;
    unique case (state_q)
      WLoadPar: begin
        walk_sched_load_valid_o[LoadPof]      = 1'b1;
        walk_sched_load_o.box.base            = par_addr_q;
        walk_sched_load_o.box.elem_bytes      = 5'(ElemBytes);
        walk_sched_load_o.box.elem_last_bytes = 5'(ElemBytes);
        walk_sched_load_o.box.group_dim       = 2'd3;
        walk_sched_load_o.box.count0          = 16'(ParWords);
        walk_sched_load_o.box.count1          = 16'd1;
        walk_sched_load_o.box.count2          = 16'd1;
        walk_sched_load_o.box.count3          = 16'd1;
        walk_sched_load_o.box.stride0         = 32'(ElemBytes);
        walk_sched_load_o.map.dst             = DstPar;
        walk_sched_load_o.map.buffer          = p_next_q;
      end
      WLoadAct: begin
        walk_sched_load_valid_o[LoadAct] = 1'b1;
        walk_sched_load_o.box.base = act_base_q;
        walk_sched_load_o.box.elem_bytes = 5'(ElemBytes);
        walk_sched_load_o.box.elem_last_bytes = (slice_final && (!is_dw || og_final)) ?
            layer_q.in_last_bytes : 5'(ElemBytes);
        walk_sched_load_o.box.count3 = 16'd1;
        walk_sched_load_o.map.dst = DstAct;
        walk_sched_load_o.map.buffer = a_next_q;
        walk_sched_load_o.map.half_width = layer_q.half_width;
        walk_sched_load_o.map.plane = layer_q.plane;
        if (layer_q.window_group_first) begin
          walk_sched_load_o.box.group_dim = 2'd0;
          walk_sched_load_o.box.count0    = 16'(slice_groups);
          walk_sched_load_o.box.stride0   = layer_q.in_group_stride;
          walk_sched_load_o.box.count1    = cols_q;
          walk_sched_load_o.box.stride1   = layer_q.in_pixel_stride;
          walk_sched_load_o.box.count2    = rows_q;
          walk_sched_load_o.box.stride2   = layer_q.in_row_stride;
          walk_sched_load_o.map.x_dim     = 2'd1;
          walk_sched_load_o.map.y_dim     = 2'd2;
        end else begin
          walk_sched_load_o.box.group_dim = 2'd2;
          walk_sched_load_o.box.count0    = cols_q;
          walk_sched_load_o.box.stride0   = layer_q.in_pixel_stride;
          walk_sched_load_o.box.count1    = rows_q;
          walk_sched_load_o.box.stride1   = layer_q.in_row_stride;
          walk_sched_load_o.box.count2    = 16'(slice_groups);
          walk_sched_load_o.box.stride2   = layer_q.in_group_stride;
          walk_sched_load_o.map.x_dim     = 2'd0;
          walk_sched_load_o.map.y_dim     = 2'd1;
        end
      end
      WLoadWgt: begin
        walk_sched_load_valid_o[LoadWgt]      = 1'b1;
        walk_sched_load_o.box.base            = wgt_addr_q;
        walk_sched_load_o.box.elem_bytes      = 5'(ElemBytes);
        walk_sched_load_o.box.elem_last_bytes = 5'(ElemBytes);
        walk_sched_load_o.box.group_dim       = 2'd3;
        walk_sched_load_o.box.count0          = 16'(chunk_size_q) << BlockElemShift;
        walk_sched_load_o.box.count1          = 16'd1;
        walk_sched_load_o.box.count2          = 16'd1;
        walk_sched_load_o.box.count3          = 16'd1;
        walk_sched_load_o.box.stride0         = 32'(ElemBytes);
        walk_sched_load_o.map.dst             = DstWgt;
        walk_sched_load_o.map.buffer          = w_next_q;
        // Depthwise vectors of 16 bytes are read in aligned pairs, because the DMA writes
        // the weight bank in whole 32-byte words. A chunk of one group therefore reads one
        // vector of its neighbour, which for the last group of the layer lies past the weights.
        if (is_dw) begin
          walk_sched_load_o.box.base   = {wgt_addr_q[AxiAddrW-1:DwBlockShift+1], 5'd0};
          walk_sched_load_o.box.count0 = 16'(dw_units + ChunkW'(dw_units[0]));
        end
      end
      default: ;
    endcase
  end

  // compute instruction
  always_comb begin
    walk_sched_compute_valid_o       = (state_q == WCompute);
    walk_sched_compute_o             = '0;
    walk_sched_compute_o.op          = layer_q.op;
    walk_sched_compute_o.int4        = layer_q.int4;
    walk_sched_compute_o.kernel_h    = layer_q.kernel_h;
    walk_sched_compute_o.kernel_w    = layer_q.kernel_w;
    walk_sched_compute_o.stride_h    = layer_q.stride_h;
    walk_sched_compute_o.stride_w    = layer_q.stride_w;
    walk_sched_compute_o.dil_h       = layer_q.dil_h;
    walk_sched_compute_o.dil_w       = layer_q.dil_w;
    walk_sched_compute_o.tile_w      = tile_w_q;
    walk_sched_compute_o.tile_h      = tile_h_q;
    walk_sched_compute_o.origin_y    = PosW'(origin_y_q);
    walk_sched_compute_o.origin_x    = PosW'(origin_x_q);
    walk_sched_compute_o.window_y    = PosW'(window_y_q);
    walk_sched_compute_o.window_x    = PosW'(window_x_q);
    walk_sched_compute_o.in_h        = layer_q.in_h;
    walk_sched_compute_o.in_w        = layer_q.in_w;
    walk_sched_compute_o.half_width  = layer_q.half_width;
    walk_sched_compute_o.plane       = layer_q.plane;
    walk_sched_compute_o.pad_value   = layer_q.pad_value;
    walk_sched_compute_o.a_buffer    = a_cur_q;
    walk_sched_compute_o.w_buffer    = w_cur_q;
    walk_sched_compute_o.c_buffer    = c_next_q;
    walk_sched_compute_o.first_group = GroupW'(chunk_group_q);
    walk_sched_compute_o.first_tap   = chunk_tap_q;
    walk_sched_compute_o.blocks      = chunk_size_q;
    walk_sched_compute_o.c_first     = (slice_q == '0) && chunk_first_q;
    walk_sched_compute_o.c_last      = slice_final && chunk_last_q;
    walk_sched_compute_o.a_last      = a_release;
    walk_sched_compute_o.group_odd   = chunk_odd_q;
    walk_sched_compute_o.group_last  = GroupW'(slice_groups - 1'b1);
  end

  // post-processing of one output-channel group
  always_comb begin
    walk_sched_post_valid_o               = (state_q == WPost);
    walk_sched_post_o                     = '0;
    walk_sched_post_o.c_buffer            = c_next_q;
    walk_sched_post_o.p_buffer            = p_cur_q;
    walk_sched_post_o.tile_w              = tile_w_q;
    walk_sched_post_o.tile_h              = tile_h_q;
    walk_sched_post_o.groups              = og_groups;
    walk_sched_post_o.last_group_channels = og_last_bytes;
    walk_sched_post_o.pixel_major         = layer_q.pixel_major;
    walk_sched_post_o.pool                = layer_q.pool;
    walk_sched_post_o.relu                = layer_q.relu;
    walk_sched_post_o.out_zero_point      = layer_q.out_zero_point;
    walk_sched_post_o.clip_min            = layer_q.clip_min;
    walk_sched_post_o.clip_max            = layer_q.clip_max;
    walk_sched_post_o.og_index            = og_q[1:0];
  end

  // store of the post-processor's stream
  always_comb begin
    walk_sched_store_valid_o                     = (state_q == WStore);
    walk_sched_store_o                           = '0;
    walk_sched_store_o.desc_last                 = og_final && tile_last_x_q && tile_last_y_q;
    walk_sched_store_o.store.box.base            = store_base_q;
    walk_sched_store_o.store.box.elem_bytes      = 5'(ElemBytes);
    walk_sched_store_o.store.box.elem_last_bytes = og_last_bytes;
    walk_sched_store_o.store.box.count3          = 16'd1;
    if (layer_q.pixel_major) begin
      walk_sched_store_o.store.box.group_dim = 2'd0;
      walk_sched_store_o.store.box.count0    = 16'(og_groups);
      walk_sched_store_o.store.box.stride0   = layer_q.out_group_stride;
      walk_sched_store_o.store.box.count1    = 16'(store_w);
      walk_sched_store_o.store.box.stride1   = layer_q.out_pixel_stride;
      walk_sched_store_o.store.box.count2    = 16'(store_h);
      walk_sched_store_o.store.box.stride2   = layer_q.out_row_stride;
    end else begin
      walk_sched_store_o.store.box.group_dim = 2'd2;
      walk_sched_store_o.store.box.count0    = 16'(store_w);
      walk_sched_store_o.store.box.stride0   = layer_q.out_pixel_stride;
      walk_sched_store_o.store.box.count1    = 16'(store_h);
      walk_sched_store_o.store.box.stride1   = layer_q.out_row_stride;
      walk_sched_store_o.store.box.count2    = 16'(og_groups);
      walk_sched_store_o.store.box.stride2   = layer_q.out_group_stride;
    end
  end

  assign walk_busy_o = (state_q != WIdle) && (state_q != WError);

  // fields only needed when the layer starts
  // verilator lint_off UNUSEDSIGNAL
  logic unused_layer_fields;
  assign unused_layer_fields = ^{
    layer_q.error,
    layer_q.irq_en,
    layer_q.fence,
    layer_q.pad_top,
    layer_q.pad_row_offset
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
