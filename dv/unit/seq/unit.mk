SEQ_TB_SOURCES := rtl/kb_pkg.sv rtl/kb_gather_pkg.sv rtl/kb_tile_seq_walk.sv rtl/kb_tile_seq_feed.sv rtl/kb_tile_seq_attn.sv rtl/kb_tile_seq_roi.sv \
  rtl/kb_tile_seq.sv rtl/chk/kb_tile_seq_chk.sv rtl/chk/kb_tile_seq_bind.sv rtl/chk/kb_tile_seq_roi_chk.sv \
  rtl/chk/kb_tile_seq_roi_bind.sv \
  dv/unit/seq/tb_kb_tile_seq.sv
SEQ_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f

$(eval $(call kb_verilator_test,test-seq,tb_kb_tile_seq,$(SEQ_TB_LISTS),dv/unit/seq/kb_tile_seq_tb.vlt $(SEQ_TB_SOURCES),,+seed=$(SEED)))

$(eval $(call kb_sim_sv_test,test-seq-sim,tb_kb_tile_seq,$(SEQ_TB_LISTS),$(SEQ_TB_SOURCES),,+seed=$(SEED)))
