module kb_vpu_chk
  import kb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        cmd_all_clear_i,
    input logic                        cmd_vpu_post_valid_i,
    input kb_post_t                    cmd_vpu_post_i,
    input logic                        cmd_vpu_post_ready_o,
    input logic                        dma_spad_wr_valid_i,
    input kb_dma_wr_t                  dma_spad_wr_i,
    input logic                        vpu_acc_rd_valid_o,
    input logic                        vpu_acc_rd_buffer_o,
    input logic           [PixelW-1:0] vpu_acc_rd_pixel_o,
    input logic                        vpu_dma_store_valid_o,
    input kb_store_word_t              vpu_dma_store_o,
    input logic                        vpu_dma_store_ready_i,
    input logic                        vpu_cmd_c_free_o,
    input logic                        vpu_cmd_c_free_buffer_o,
    input logic                        vpu_cmd_p_free_o,
    input logic                        vpu_cmd_p_free_buffer_o,
    input logic                        vpu_agen_ofs_wr_valid_o,
    input kb_ofs_wr_t                  vpu_agen_ofs_wr_o,
    input logic                        vpu_cmd_o_ready_o,
    input logic                        busy_q,
    input logic                        issue,
    input logic           [       1:0] gap_q,
    input logic           [       1:0] pushes_q,
    input logic                        pack_valid,
    input kb_post_t                    post_q,
    input logic                        store_push,
    input logic                        store_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic       accept;
  logic [1:0] param_busy_q;
  int         posts_open_q;

  assign accept = cmd_vpu_post_valid_i && cmd_vpu_post_ready_o;

  // P buffers between acceptance and release, both of them for a POST over two C buffers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_busy_q <= '0;
    end else if (cmd_all_clear_i) begin
      param_busy_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (accept && ((cmd_vpu_post_i.p_buffer == 1'(b)) || cmd_vpu_post_i.c_both)) begin
          param_busy_q[b] <= 1'b1;
        end else if (vpu_cmd_p_free_o && (vpu_cmd_p_free_buffer_o == 1'(b))) begin
          param_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // P buffers held by POSTs accepted and not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posts_open_q <= 0;
    end else if (cmd_all_clear_i) begin
      posts_open_q <= 0;
    end else begin
      posts_open_q <= posts_open_q + (accept ? 1 + int'(cmd_vpu_post_i.c_both) : 0)
          - int'(vpu_cmd_p_free_o);
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // known controls
  a_controls_known :
  assert property (!$isunknown(
      {
        cmd_all_clear_i,
        cmd_vpu_post_valid_i,
        cmd_vpu_post_ready_o,
        dma_spad_wr_valid_i,
        vpu_acc_rd_valid_o,
        vpu_dma_store_valid_o,
        vpu_dma_store_ready_i,
        vpu_cmd_c_free_o,
        vpu_cmd_p_free_o,
        vpu_agen_ofs_wr_valid_o,
        vpu_cmd_o_ready_o
      }
  ));

  a_post_known :
  assert property (cmd_vpu_post_valid_i |-> !$isunknown(cmd_vpu_post_i));

  a_read_known :
  assert property (vpu_acc_rd_valid_o |-> !$isunknown({vpu_acc_rd_buffer_o, vpu_acc_rd_pixel_o}));

  a_store_known :
  assert property (vpu_dma_store_valid_o |-> !$isunknown(vpu_dma_store_o));

  // POST handshake, held by the command processor
  a_post_held :
  assert property (cmd_vpu_post_valid_i && !cmd_vpu_post_ready_o && !cmd_all_clear_i
      |=> cmd_vpu_post_valid_i && $stable(
      cmd_vpu_post_i
  ));

  a_post_shape :
  assert property (cmd_vpu_post_valid_i |-> cmd_vpu_post_i.tile_w != '0
      && cmd_vpu_post_i.tile_h != '0 && int'(cmd_vpu_post_i.tile_w) * int'(cmd_vpu_post_i.tile_h)
      <= TilePixels && (cmd_vpu_post_i.groups == 2'd1 || cmd_vpu_post_i.groups == 2'd2));

  // only a POST of one group, outside offset mode, takes the upper channels alone
  a_group_high_single :
  assert property (cmd_vpu_post_valid_i && cmd_vpu_post_i.group_high
      |-> (cmd_vpu_post_i.groups == 2'd1) && !cmd_vpu_post_i.offsets_mode
      && !cmd_vpu_post_i.c_both);

  // Offset mode packs records pixel by pixel. Two or four offset groups need both C buffers
  // in one POST, because a record split between POSTs elsewhere than at byte 20 of record 2
  // would cut a 4-byte strobe lane, and the second POST of four groups starts at group 2.
  // Only a POST that fills the offset buffer is held to its 128 records; a stored offset
  // output never writes it.
  a_offset_post_shape :
  assert property (cmd_vpu_post_valid_i && cmd_vpu_post_i.offsets_mode |->
      cmd_vpu_post_i.pool == PoolNone && cmd_vpu_post_i.offset_groups_log2 != 2'd3
      && cmd_vpu_post_i.c_both == (cmd_vpu_post_i.offset_groups_log2 != 2'd0)
      && (cmd_vpu_post_i.og_index == 2'd0 || (cmd_vpu_post_i.og_index == 2'd2
      && cmd_vpu_post_i.offset_groups_log2 == 2'd2))
      && (cmd_vpu_post_i.offsets_store || int'(cmd_vpu_post_i.tile_w)
      * int'(cmd_vpu_post_i.tile_h) * (1 << cmd_vpu_post_i.offset_groups_log2) <= TilePixels));

  a_offset_store_only_in_offset_mode :
  assert property (cmd_vpu_post_valid_i && cmd_vpu_post_i.offsets_store |->
      cmd_vpu_post_i.offsets_mode);

  // A read that pushes several words is followed by as many cycles, so the packer holds
  // at most one word of the previous group when the next one arrives.
  a_pack_spacing :
  assert property (pack_valid |-> pushes_q <= 2'd1);

  a_gap_quiet :
  assert property (gap_q != '0 |-> !issue);

  a_offset_write_known :
  assert property (vpu_agen_ofs_wr_valid_o |-> !$isunknown(vpu_agen_ofs_wr_o));

  // records sit at words 4r to 4r + 2, word 4r + 3 is the address generator's copy
  a_offset_write_part :
  assert property (vpu_agen_ofs_wr_valid_o |-> vpu_agen_ofs_wr_o.addr[1:0] != 2'd3
      && vpu_agen_ofs_wr_o.strobe != '0);

  // store handshake towards the DMA
  a_store_held :
  assert property (vpu_dma_store_valid_o && !vpu_dma_store_ready_i && !cmd_all_clear_i
      |=> vpu_dma_store_valid_o && $stable(
      vpu_dma_store_o
  ));

  a_store_room :
  assert property (store_push |-> store_ready);

  // reads stay inside the tile and the buffers of the current POST
  a_read_in_tile :
  assert property (vpu_acc_rd_valid_o |-> busy_q
      && (vpu_acc_rd_buffer_o == post_q.c_buffer || post_q.c_both)
      && int'(vpu_acc_rd_pixel_o) < int'(post_q.tile_w) * int'(post_q.tile_h));

  // parameters are not written under a POST that reads them
  a_param_write_free :
  assert property (dma_spad_wr_valid_i && dma_spad_wr_i.dst == DstPar
      |-> !param_busy_q[dma_spad_wr_i.bank[0]]);

  // every POST is released once
  a_release_order :
  assert property (posts_open_q >= 0 && posts_open_q <= 3);

  a_c_free_buffer :
  assert property (vpu_cmd_c_free_o |-> $past(
      busy_q
  ) && (vpu_cmd_c_free_buffer_o == $past(
      post_q.c_buffer
  ) || $past(
      post_q.c_both
  )));

  // the offset buffer is reported ready only after an offset write
  a_offset_ready_after_write :
  assert property (vpu_cmd_o_ready_o |-> $past(vpu_agen_ofs_wr_valid_o));

endmodule
