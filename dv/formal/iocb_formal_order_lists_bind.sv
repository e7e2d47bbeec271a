bind iocb_order_table iocb_order_lists_checker #(
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_order_lists_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .shadow_live(u_commit_order_checker.live),
    .shadow_id_flat(u_commit_order_checker.id_flat),
    .shadow_tag_flat(u_commit_order_checker.tag_flat),
    .shadow_relaxed(u_commit_order_checker.relaxed),
    .shadow_ido(u_commit_order_checker.ido),
    .shadow_older_flat(u_commit_order_checker.older_flat),
    .entry_live(entry_live),
    .entry_ido({
      g_write_entry[3].u_entry.ido_reg,
      g_write_entry[2].u_entry.ido_reg,
      g_write_entry[1].u_entry.ido_reg,
      g_write_entry[0].u_entry.ido_reg
    }),
    .entry_relaxed({
      g_write_entry[3].u_entry.relaxed_reg,
      g_write_entry[2].u_entry.relaxed_reg,
      g_write_entry[1].u_entry.relaxed_reg,
      g_write_entry[0].u_entry.relaxed_reg
    }),
    .entry_pred_valid(entry_pred_valid),
    .entry_pred_index(entry_pred_index),
    .entry_succ_valid(entry_succ_valid),
    .entry_succ_index(entry_succ_index),
    .entry_succ_chainable(entry_succ_chainable),
    .entry_tail(entry_tail),
    .wt_id_flat(wt_id_flat),
    .wt_tag_flat(wt_tag_flat),
    .unlink_valid(unlink_valid_reg),
    .unlink_index(unlink_index_reg),
    .unlink_onehot(unlink_onehot_reg)
);

bind iocb_formal_order_table iocb_order_env_record_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_order_env_record_checker (
    .clk(clk),
    .rst_n(rst_n),
    .env_live(u_order_table_env.live),
    .env_allocated(u_order_table_env.allocated),
    .env_retired(u_order_table_env.retired),
    .record_live(u_order_table.u_commit_order_checker.live),
    .record_linking(u_order_table.u_order_lists_checker.linking),
    .unlink_onehot(u_order_table.unlink_onehot_reg)
);
