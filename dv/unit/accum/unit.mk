ACCUM_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f
ACCUM_TB_SOURCES := dv/unit/back/kb_back_tb.vlt rtl/kb_pkg.sv rtl/kb_acc_hazard.sv rtl/kb_accum.sv \
  rtl/chk/kb_acc_hazard_chk.sv rtl/chk/kb_acc_hazard_bind.sv rtl/chk/kb_accum_chk.sv \
  rtl/chk/kb_accum_bind.sv dv/unit/accum/tb_kb_accum.sv

$(eval $(call kb_verilator_test,test-accum,tb_kb_accum,$(ACCUM_TB_LISTS),$(ACCUM_TB_SOURCES),,+seed=$(SEED)))
$(eval $(call kb_verilator_test,test-accum-map-low,tb_kb_accum,$(ACCUM_TB_LISTS),$(ACCUM_TB_SOURCES),,+seed=$(SEED) +map_low=1))

ACCUM_SIM_SOURCES := $(filter-out %.vlt,$(ACCUM_TB_SOURCES))

$(eval $(call kb_sim_sv_test,test-accum-sim,tb_kb_accum,$(ACCUM_TB_LISTS),$(ACCUM_SIM_SOURCES),,+seed=$(SEED)))
