DMA_TB_LISTS := dv/unit/dma/kb_dma_tb.f
DMA_TB_TOP := dv/unit/dma/tb_kb_dma.sv

$(eval $(call kb_verilator_test,test-dma,tb_kb_dma,$(DMA_TB_LISTS),dv/unit/dma/kb_dma_tb.vlt $(DMA_TB_TOP),,+seed=$(SEED)))
$(eval $(call kb_sim_sv_test,test-dma-sim,tb_kb_dma,$(DMA_TB_LISTS),$(DMA_TB_TOP),$(call sim_random_start,kb_dma),+seed=$(SEED)))
