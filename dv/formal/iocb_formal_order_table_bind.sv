bind iocb_formal_order_table iocb_order_table_env #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_order_table_env (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .wt_free_valid(wt_free_valid),
    .wt_free_index(wt_free_index),
    .wt_may_commit(wt_may_commit),
    .wt_chain_valid(wt_chain_valid),
    .wt_chain_index_flat(wt_chain_index_flat)
);
