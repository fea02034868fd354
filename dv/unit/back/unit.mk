BACK_TB_LISTS := rtl/lib/kb_lib.f rtl/kb_lib_sim.f

MAC_TB_SOURCES := dv/unit/back/kb_back_tb.vlt rtl/kb_pkg.sv rtl/kb_mac_column.sv \
  rtl/kb_mac_array.sv rtl/chk/kb_mac_array_chk.sv rtl/chk/kb_mac_array_bind.sv \
  dv/unit/back/tb_kb_mac_array.sv

$(eval $(call kb_verilator_test,test-mac,tb_kb_mac_array,,$(MAC_TB_SOURCES),,+seed=$(SEED)))

VPU_TB_SOURCES := dv/unit/back/kb_back_tb.vlt rtl/kb_pkg.sv rtl/kb_vpu_pkg.sv rtl/kb_sigmoid.sv \
  rtl/kb_vpu_pack.sv rtl/kb_vpu.sv rtl/chk/kb_vpu_chk.sv \
  rtl/chk/kb_vpu_bind.sv dv/unit/back/tb_kb_vpu.sv

$(eval $(call kb_verilator_test,test-vpu,tb_kb_vpu,$(BACK_TB_LISTS),$(VPU_TB_SOURCES),,+seed=$(SEED)))

MAC_SIM_SOURCES := $(filter-out %.vlt,$(MAC_TB_SOURCES))
VPU_SIM_SOURCES := $(filter-out %.vlt,$(VPU_TB_SOURCES))

$(eval $(call kb_sim_sv_test,test-mac-sim,tb_kb_mac_array,,$(MAC_SIM_SOURCES),,+seed=$(SEED)))
$(eval $(call kb_sim_sv_test,test-vpu-sim,tb_kb_vpu,$(BACK_TB_LISTS),$(VPU_SIM_SOURCES),,+seed=$(SEED)))
