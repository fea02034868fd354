CMD_TB_RTL := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_tile.sv rtl/kb_cmd_attn.sv \
  rtl/kb_cmd_roi.sv rtl/kb_cmd_walk_emit.sv rtl/kb_cmd_walker.sv rtl/kb_cmd_board.sv \
  rtl/kb_cmd_drain.sv rtl/kb_cmd_sched.sv rtl/chk/kb_cmd_walker_chk.sv \
  rtl/chk/kb_cmd_walker_bind.sv rtl/chk/kb_cmd_sched_chk.sv rtl/chk/kb_cmd_sched_bind.sv \
  rtl/chk/kb_cmd_attn_chk.sv rtl/chk/kb_cmd_attn_bind.sv \
  rtl/chk/kb_cmd_roi_chk.sv rtl/chk/kb_cmd_roi_bind.sv
CMD_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f

$(eval $(call kb_verilator_test,test-cmd-attn,tb_kb_cmd_attn,$(CMD_TB_LISTS),dv/unit/cmd/kb_cmd_tb.vlt $(CMD_TB_RTL) dv/unit/cmd/tb_kb_cmd_attn.sv,,+seed=$(SEED)))
$(eval $(call kb_verilator_test,test-cmd-roi,tb_kb_cmd_roi,$(CMD_TB_LISTS),dv/unit/cmd/kb_cmd_tb.vlt $(CMD_TB_RTL) dv/unit/cmd/tb_kb_cmd_roi.sv,,+seed=$(SEED)))

CMD_ROI_FETCH_SOURCES := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_roi_fetch.sv \
  rtl/chk/kb_cmd_roi_fetch_chk.sv rtl/chk/kb_cmd_roi_fetch_bind.sv dv/unit/cmd/tb_kb_cmd_roi_fetch.sv

$(eval $(call kb_verilator_test,test-cmd-roi-fetch,tb_kb_cmd_roi_fetch,,dv/unit/cmd/kb_cmd_tb.vlt $(CMD_ROI_FETCH_SOURCES),,+seed=$(SEED)))

CMD_DECODE_SOURCES := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_arith.sv rtl/kb_cmd_check.sv \
  rtl/kb_cmd_decode_level.sv rtl/kb_cmd_decode.sv rtl/chk/kb_cmd_decode_chk.sv rtl/chk/kb_cmd_decode_bind.sv \
  dv/unit/cmd/tb_kb_cmd_decode.sv

$(eval $(call kb_verilator_test,test-cmd-decode,tb_kb_cmd_decode,,dv/unit/cmd/kb_cmd_tb.vlt $(CMD_DECODE_SOURCES),,+seed=$(SEED)))

CMD_CODEBOOK_SOURCES := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_arith.sv rtl/kb_cmd_check.sv \
  rtl/kb_cmd_decode_level.sv rtl/kb_cmd_decode.sv rtl/chk/kb_cmd_decode_chk.sv \
  rtl/chk/kb_cmd_decode_bind.sv rtl/kb_cmd_tile.sv rtl/kb_cmd_attn.sv rtl/kb_cmd_roi.sv \
  rtl/kb_cmd_walk_emit.sv rtl/kb_cmd_walker.sv \
  rtl/chk/kb_cmd_walker_chk.sv rtl/chk/kb_cmd_walker_bind.sv dv/unit/cmd/tb_kb_cmd_codebook.sv

$(eval $(call kb_verilator_test,test-cmd-codebook,tb_kb_cmd_codebook,,dv/unit/cmd/kb_cmd_tb.vlt $(CMD_CODEBOOK_SOURCES),,+seed=$(SEED)))

CMD_CUT_SOURCES := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_arith.sv rtl/kb_cmd_check.sv \
  rtl/kb_cmd_decode_level.sv rtl/kb_cmd_decode.sv rtl/chk/kb_cmd_decode_chk.sv rtl/chk/kb_cmd_decode_bind.sv \
  rtl/kb_cmd_tile.sv rtl/kb_cmd_attn.sv rtl/kb_cmd_roi.sv rtl/kb_cmd_walk_emit.sv \
  rtl/kb_cmd_walker.sv rtl/chk/kb_cmd_walker_chk.sv rtl/chk/kb_cmd_walker_bind.sv \
  dv/unit/cmd/tb_kb_cmd_cut.sv

$(eval $(call kb_verilator_test,test-cmd-cut,tb_kb_cmd_cut,,dv/unit/cmd/kb_cmd_tb.vlt $(CMD_CUT_SOURCES),,+seed=$(SEED)))
$(eval $(call kb_sim_sv_test,test-cmd-cut-sim,tb_kb_cmd_cut,,$(CMD_CUT_SOURCES),$(call sim_random_start,kb_cmd_walker),+seed=$(SEED)))

CMD_DRAIN_SOURCES := rtl/kb_pkg.sv rtl/kb_cmd_pkg.sv rtl/kb_cmd_board.sv rtl/kb_cmd_drain.sv \
  rtl/kb_cmd_sched.sv rtl/chk/kb_cmd_sched_chk.sv rtl/chk/kb_cmd_sched_bind.sv \
  dv/unit/cmd/tb_kb_cmd_drain.sv

$(eval $(call kb_verilator_test,test-cmd-drain,tb_kb_cmd_drain,$(CMD_TB_LISTS),dv/unit/cmd/kb_cmd_tb.vlt $(CMD_DRAIN_SOURCES),,+seed=$(SEED)))
$(eval $(call kb_sim_sv_test,test-cmd-drain-sim,tb_kb_cmd_drain,$(CMD_TB_LISTS),$(CMD_DRAIN_SOURCES),$(call sim_random_start,kb_cmd_sched),+seed=$(SEED)))
