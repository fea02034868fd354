bind kb_dma_rd_ctx kb_dma_rd_ctx_chk #(
    .BeatBits($bits(kb_dma_pkg::kb_dma_beat_t)),
    .OwnerBits($bits({alloc_ctx_i.kind, alloc_ctx_i.load_class, alloc_ctx_i.slot, alloc_ctx_i.tag}))
) u_kb_dma_rd_ctx_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear         (clear),
    .run_i         (run_i),
    .axi_rvalid_i  (axi_rvalid_i),
    .axi_rready_o  (axi_rready_o),
    .head_pop      (head_pop),
    .beat_in       (beat_in),
    .head_valid_q  (head_valid_q),
    .head_q        (head_q),
    .head_id       (head_q.id),
    .head_select_q (head_select_q),
    .spare_valid_q (spare_valid_q),
    .spare_q       (spare_q),
    .spare_id      (spare_q.id),
    .spare_select_q(spare_select_q),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i    (alloc_id_i),
    .alloc_owner   ({alloc_ctx_i.kind, alloc_ctx_i.load_class, alloc_ctx_i.slot, alloc_ctx_i.tag}),
    .work          (work),
    .head_owner    ({ctx.kind, ctx.load_class, ctx.slot, ctx.tag})
);
