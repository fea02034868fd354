GATHER_TB_SOURCES := rtl/kb_pkg.sv rtl/kb_gather_pkg.sv rtl/kb_acc_hazard.sv \
  rtl/kb_gather_miss.sv rtl/kb_gather.sv \
  rtl/chk/kb_gather_miss_chk.sv rtl/chk/kb_gather_miss_bind.sv \
  rtl/chk/kb_gather_chk.sv rtl/chk/kb_gather_bind.sv \
  dv/unit/gather/tb_kb_gather.sv
GATHER_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f

$(eval $(call kb_verilator_test,test-gather,tb_kb_gather,$(GATHER_TB_LISTS),dv/unit/gather/kb_gather_tb.vlt $(GATHER_TB_SOURCES),,+seed=$(SEED)))

$(eval $(call kb_sim_sv_test,test-gather-sim,tb_kb_gather,$(GATHER_TB_LISTS),$(GATHER_TB_SOURCES),,+seed=$(SEED)))
