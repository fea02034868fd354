bind kb_dma_walk kb_dma_walk_chk u_kb_dma_walk_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .split_valid_q (split_valid_q),
    .run_take      (run_take),
    .emit          (emit),
    .run_final_q   (run_final_q),
    .in_last_elem_q(in_last_elem_q),
    .past_last_q   (past_last_q),
    .left_q        (left_q),
    .to_page_q     (to_page_q),
    .split_empty   (split_run_q.empty),
    .run_last_start(run_q.last_start),
    .before_page_q (before_page_q)
);
