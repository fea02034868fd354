[tasks]
ids_4

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top fv_dma_rd kb_pkg.sv kb_dma_pkg.sv kb_ram_macro_pkg.sv kb_ram_1r1w.sv kb_fifo.sv kb_dma_rd_arb.sv kb_dma_rd_ctx.sv fv_dma_rd.sv
prep -top fv_dma_rd
async2sync

[files]
$KB_GEN/kb_pkg.sv
$KB_GEN/kb_dma_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_macro_pkg.sv
$KB_ROOT/rtl/lib/kb_ram_1r1w.sv
$KB_ROOT/rtl/lib/kb_fifo.sv
$KB_ROOT/rtl/kb_dma_rd_arb.sv
$KB_ROOT/rtl/kb_dma_rd_ctx.sv
$KB_ROOT/dv/formal/fv_dma_rd.sv
