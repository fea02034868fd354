rtl/kb_pkg.sv
-f rtl/lib/kb_lib.f
rtl/kb_dma_pkg.sv
rtl/kb_dma_walk.sv
rtl/kb_dma_rd_gen.sv
rtl/kb_dma_rd_arb.sv
rtl/kb_dma_rd_ctx.sv
rtl/kb_dma_rd_out.sv
rtl/kb_dma_wr_pack.sv
rtl/kb_dma_wr.sv
rtl/kb_dma.sv
dv/unit/dma/kb_dma_ref_pkg.sv
rtl/chk/kb_dma_chk.sv
rtl/chk/kb_dma_rd_ctx_chk.sv
rtl/chk/kb_dma_walk_chk.sv
rtl/chk/kb_dma_bind.sv
rtl/chk/kb_dma_rd_ctx_bind.sv
rtl/chk/kb_dma_walk_bind.sv
