LIB_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f dv/unit/lib/kb_lib_tb.f

$(eval $(call kb_verilator_test,test-lib,tb_kb_lib,$(LIB_TB_LISTS),dv/unit/lib/tb_kb_lib.sv,,))
$(eval $(call kb_verilator_harness_test,test-lib-harness,kb_lib_tb_core,$(LIB_TB_LISTS),dv/unit/lib/kb_lib_harness.cpp,,))
$(eval $(call kb_sim_sv_test,test-lib-sim,tb_kb_lib,$(LIB_TB_LISTS),dv/unit/lib/tb_kb_lib.sv,$(call sim_random_start,kb_fifo),))
$(eval $(call kb_sim_harness_test,test-lib-sim-harness,kb_lib_tb_core,$(LIB_TB_LISTS),dv/unit/lib/kb_lib_harness.cpp,,))
