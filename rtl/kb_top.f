rtl/kb_pkg.sv
rtl/kb_cmd_pkg.sv
rtl/kb_dma_pkg.sv
rtl/kb_gather_pkg.sv
rtl/kb_vpu_pkg.sv
-f rtl/lib/kb_lib.f
rtl/kb_host_client.sv
rtl/kb_host_if.sv
rtl/kb_cmd_arith.sv
rtl/kb_cmd_fetch.sv
rtl/kb_cmd_check.sv
rtl/kb_cmd_decode_level.sv
rtl/kb_cmd_decode.sv
rtl/kb_cmd_tile.sv
rtl/kb_cmd_attn.sv
rtl/kb_cmd_roi_fetch.sv
rtl/kb_cmd_roi.sv
rtl/kb_cmd_walk_emit.sv
rtl/kb_cmd_walker.sv
rtl/kb_cmd_board.sv
rtl/kb_cmd_drain.sv
rtl/kb_cmd_sched.sv
rtl/kb_cmd_client.sv
rtl/kb_cmd_proc.sv
rtl/kb_dma_walk.sv
rtl/kb_dma_rd_arb.sv
rtl/kb_dma_rd_gen.sv
rtl/kb_dma_rd_ctx.sv
rtl/kb_dma_rd_out.sv
rtl/kb_dma_wr_pack.sv
rtl/kb_dma_wr.sv
rtl/kb_dma.sv
rtl/kb_act_spad.sv
rtl/kb_wgt_spad.sv
rtl/kb_tile_seq_walk.sv
rtl/kb_tile_seq_feed.sv
rtl/kb_tile_seq_attn.sv
rtl/kb_tile_seq_roi.sv
rtl/kb_tile_seq.sv
rtl/kb_agen_ref.sv
rtl/kb_agen_deform.sv
rtl/kb_agen.sv
rtl/kb_acc_hazard.sv
rtl/kb_gather_miss.sv
rtl/kb_gather.sv
rtl/kb_interp_reduce.sv
rtl/kb_interp.sv
rtl/kb_mac_column.sv
rtl/kb_mac_array.sv
rtl/kb_accum.sv
rtl/kb_sigmoid.sv
rtl/kb_vpu_pack.sv
rtl/kb_vpu.sv
rtl/kb_top.sv
