bind kb_acc_hazard kb_acc_hazard_chk u_kb_acc_hazard_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_all_clear_i(cmd_all_clear_i),
    .head_tag_i     (head_tag_i),
    .head_clear_o   (head_clear_o),
    .head_issue_i   (head_issue_i)
);
