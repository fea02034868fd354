FORMAL_DIR = $(BUILD)/formal
FORMAL_GEN = $(FORMAL_DIR)/gen
FORMAL_PROCS ?= 2

# $(eval $(call kb_formal_shrink,SOURCE,TARGET,CHANGES)): a copy of a package with constants
# made smaller, each change written 'OLD=>NEW', which fails when OLD is not found once
define kb_formal_shrink
$(FORMAL_GEN)/$(2): $(1) dv/formal/shrink.py
	@python3 dv/formal/shrink.py $(1) $$@ $(3)
endef

# $(eval $(call kb_formal_job,NAME,SBY_FILE,TASKS,GENERATED_FILES))
define kb_formal_job
FORMAL_TARGETS += formal-$(1)
.PHONY: formal-$(1)
formal-$(1): $(4)
	@mkdir -p $(BUILD)/logs $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(1) $(addprefix $(FORMAL_DIR)/$(1)_,$(3))
	@echo "proof formal-$(1)"
	@command -v sby > /dev/null || { echo "FAIL formal-$(1): sby not found"; false; }
	@cd $(FORMAL_DIR) && KB_ROOT=$(CURDIR) KB_GEN=$(abspath $(FORMAL_GEN)) \
	  sby -f -j $(FORMAL_PROCS) --prefix $(1) $(CURDIR)/dv/formal/$(2) $(3) > $(1).log 2>&1 || true
	@python3 dv/formal/report.py --job formal-$(1) --prefix $(FORMAL_DIR)/$(1) --tasks $(3) \
	  | tee $(BUILD)/logs/formal-$(1).log
endef

$(eval $(call kb_formal_shrink,rtl/lib/kb_ram_macro_pkg.sv,kb_ram_macro_pkg.sv,'FlopBitsMax = 4096;=>FlopBitsMax = 8;'))
$(eval $(call kb_formal_shrink,rtl/kb_pkg.sv,kb_pkg.sv,'AxiIdW = 4;=>AxiIdW = 2;' 'AxiReadIds = 16;=>AxiReadIds = 4;'))
$(eval $(call kb_formal_shrink,rtl/kb_pkg.sv,kb_pkg_gather.sv,'AxiAddrW = 40;=>AxiAddrW = 20;'))
$(eval $(call kb_formal_shrink,rtl/kb_gather_pkg.sv,kb_gather_pkg.sv,'MissSlots = 32;=>MissSlots = 4;' 'SlotW = 5;=>SlotW = 2;' 'PoolEntries = 32;=>PoolEntries = 4;' 'EntryW = 5;=>EntryW = 2;' 'LineTagW = 6;=>LineTagW = 3;' 'UserW = 6;=>UserW = 3;'))
$(eval $(call kb_formal_shrink,rtl/kb_dma_pkg.sv,kb_dma_pkg.sv,'BulkIdsMax = 12;=>BulkIdsMax = 3;'))

$(eval $(call kb_formal_job,fifo,fifo.sby,flops_3 flops_4 ram_4,$(FORMAL_GEN)/kb_ram_macro_pkg.sv))
$(eval $(call kb_formal_job,acc_hazard,acc_hazard.sby,shipped,))
$(eval $(call kb_formal_job,ram,ram.sby,flops_5 flops_8,))
$(eval $(call kb_formal_job,dma_rd,dma_rd.sby,ids_4,$(FORMAL_GEN)/kb_pkg.sv $(FORMAL_GEN)/kb_dma_pkg.sv))
$(eval $(call kb_formal_job,gather_miss,gather_miss.sby,slots_4,$(FORMAL_GEN)/kb_pkg_gather.sv $(FORMAL_GEN)/kb_gather_pkg.sv))
$(eval $(call kb_formal_job,cmd_sched,cmd_sched.sby,shipped,))
$(eval $(call kb_formal_job,cmd_decode,cmd_decode.sby,shipped,))
$(eval $(call kb_formal_shrink,rtl/kb_pkg.sv,kb_pkg_client.sv,'RingIdxW = 12;=>RingIdxW = 3;'))
$(eval $(call kb_formal_shrink,rtl/kb_cmd_pkg.sv,kb_cmd_pkg_client.sv,'ResumeW = 32;=>ResumeW = 4;'))
$(eval $(call kb_formal_job,cmd_client,cmd_client.sby,ring_3,$(FORMAL_GEN)/kb_pkg_client.sv $(FORMAL_GEN)/kb_cmd_pkg_client.sv))
$(eval $(call kb_formal_shrink,rtl/kb_pkg.sv,kb_pkg_roi.sv,'RoiCoordW = 32;=>RoiCoordW = 8;' 'RoiSumW = 42;=>RoiSumW = 14;'))
$(eval $(call kb_formal_job,tile_seq_roi,tile_seq_roi.sby,coords_8,$(FORMAL_GEN)/kb_pkg_roi.sv))
$(eval $(call kb_formal_job,tile_seq_feed,tile_seq_feed.sby,shipped,))
$(eval $(call kb_formal_job,ecc,ecc.sby,shipped,))
