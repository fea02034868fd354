-f rtl/kb_lib_sim.f
rtl/chk/kb_host_client_chk.sv
rtl/chk/kb_host_if_chk.sv
rtl/chk/kb_cmd_fetch_chk.sv
rtl/chk/kb_cmd_decode_chk.sv
rtl/chk/kb_cmd_roi_fetch_chk.sv
rtl/chk/kb_cmd_walker_chk.sv
rtl/chk/kb_cmd_attn_chk.sv
rtl/chk/kb_cmd_roi_chk.sv
rtl/chk/kb_cmd_sched_chk.sv
rtl/chk/kb_cmd_client_chk.sv
rtl/chk/kb_cmd_proc_chk.sv
rtl/chk/kb_act_spad_chk.sv
rtl/chk/kb_wgt_spad_chk.sv
rtl/chk/kb_ecc_chk.sv
rtl/chk/kb_ecc_write_chk.sv
rtl/chk/kb_tile_seq_chk.sv
rtl/chk/kb_tile_seq_roi_chk.sv
rtl/chk/kb_agen_chk.sv
rtl/chk/kb_agen_deform_chk.sv
rtl/chk/kb_gather_chk.sv
rtl/chk/kb_gather_miss_chk.sv
rtl/chk/kb_interp_chk.sv
rtl/chk/kb_mac_array_chk.sv
rtl/chk/kb_accum_chk.sv
rtl/chk/kb_acc_hazard_chk.sv
rtl/chk/kb_vpu_chk.sv
rtl/chk/kb_dma_chk.sv
rtl/chk/kb_dma_rd_ctx_chk.sv
rtl/chk/kb_dma_walk_chk.sv
rtl/chk/kb_host_client_bind.sv
rtl/chk/kb_host_if_bind.sv
rtl/chk/kb_cmd_proc_bind.sv
rtl/chk/kb_cmd_fetch_bind.sv
rtl/chk/kb_cmd_decode_bind.sv
rtl/chk/kb_cmd_roi_fetch_bind.sv
rtl/chk/kb_cmd_walker_bind.sv
rtl/chk/kb_cmd_attn_bind.sv
rtl/chk/kb_cmd_roi_bind.sv
rtl/chk/kb_cmd_sched_bind.sv
rtl/chk/kb_cmd_client_bind.sv
rtl/chk/kb_agen_bind.sv
rtl/chk/kb_agen_deform_bind.sv
rtl/chk/kb_gather_bind.sv
rtl/chk/kb_gather_miss_bind.sv
rtl/chk/kb_tile_seq_bind.sv
rtl/chk/kb_tile_seq_roi_bind.sv
rtl/chk/kb_act_spad_bind.sv
rtl/chk/kb_wgt_spad_bind.sv
rtl/chk/kb_ecc_bind.sv
rtl/chk/kb_interp_bind.sv
rtl/chk/kb_mac_array_bind.sv
rtl/chk/kb_accum_bind.sv
rtl/chk/kb_acc_hazard_bind.sv
rtl/chk/kb_vpu_bind.sv
rtl/chk/kb_dma_bind.sv
rtl/chk/kb_dma_rd_ctx_bind.sv
rtl/chk/kb_dma_walk_bind.sv
