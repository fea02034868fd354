AGEN_TB_SOURCES := rtl/kb_pkg.sv rtl/kb_gather_pkg.sv rtl/kb_agen_ref.sv rtl/kb_agen_deform.sv \
  rtl/kb_agen.sv \
  rtl/chk/kb_agen_deform_chk.sv rtl/chk/kb_agen_deform_bind.sv \
  rtl/chk/kb_agen_chk.sv rtl/chk/kb_agen_bind.sv \
  dv/unit/agen/tb_kb_agen.sv
AGEN_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f

$(eval $(call kb_verilator_test,test-agen,tb_kb_agen,$(AGEN_TB_LISTS),dv/unit/agen/kb_agen_tb.vlt $(AGEN_TB_SOURCES),,+seed=$(SEED)))

$(eval $(call kb_sim_sv_test,test-agen-sim,tb_kb_agen,$(AGEN_TB_LISTS),$(AGEN_TB_SOURCES),,+seed=$(SEED)))
