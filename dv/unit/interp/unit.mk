INTERP_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f
INTERP_TB_SOURCES := dv/unit/back/kb_back_tb.vlt dv/unit/interp/kb_interp_tb.vlt \
  rtl/kb_pkg.sv rtl/kb_interp_reduce.sv rtl/kb_interp.sv rtl/chk/kb_interp_chk.sv \
  rtl/chk/kb_interp_bind.sv dv/unit/interp/tb_kb_interp.sv dv/unit/interp/kb_interp_model.cpp

$(eval $(call kb_verilator_test,test-interp,tb_kb_interp,$(INTERP_TB_LISTS),$(INTERP_TB_SOURCES),,+seed=$(SEED)))

INTERP_SIM_SOURCES := $(filter-out %.vlt,$(INTERP_TB_SOURCES))

$(eval $(call kb_sim_sv_test,test-interp-sim,tb_kb_interp,$(INTERP_TB_LISTS),$(INTERP_SIM_SOURCES),,+seed=$(SEED)))
