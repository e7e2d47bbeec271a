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
    .unlink_onehot(unlink_onehot_reg),
    .leave_onehot(leave_onehot_reg),
    .link_write_live(link_write_live),
    .link_write_index(link_write_index_reg),
    .link_pred_valid(link_pred_valid),
    .link_pred_index(link_pred_index)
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

bind iocb_order_table_write_entry iocb_order_entry_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_order_entry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .live_reg(live_reg),
    .ido_reg(ido_reg),
    .relaxed_reg(relaxed_reg),
    .pred_valid_reg(pred_valid_reg),
    .succ_valid_reg(succ_valid_reg),
    .succ_index_reg(succ_index_reg),
    .succ_chainable_reg(succ_chainable_reg),
    .may_commit_reg(may_commit_reg),
    .chain_valid_reg(chain_valid_reg),
    .chain_index_reg(chain_index_reg),
    .unlink_self(unlink_self),
    .pred_valid_after(pred_valid_after)
);

bind iocb_formal_order_table iocb_order_copy_checker #(
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH)
) u_order_copy_checker (
    .clk(clk),
    .rst_n(rst_n),
    .unlink_valid(u_order_table.unlink_valid_reg),
    .unlink_index(u_order_table.unlink_index_reg),
    .unlink_group_valid(u_order_table.unlink_group_valid_reg[0]),
    .unlink_group_index(u_order_table.unlink_group_index_reg[WT_INDEX_WIDTH-1:0]),
    .wline_id(s_wline_id),
    .wline_tag(s_wline_tag),
    .wline_line(s_wline_line),
    .wkey_id(u_order_table.wkey_id_reg[ID_WIDTH-1:0]),
    .wkey_tag(u_order_table.wkey_tag_reg[IOCB_TAG_WIDTH-1:0]),
    .wkey_line(u_order_table.wkey_line_reg[LINE_ADDR_WIDTH-1:0])
);

bind iocb_order_table iocb_order_leave_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .COPIES(LEAVE_COPIES)
) u_order_leave_checker (
    .clk(clk),
    .rst_n(rst_n),
    .leave_onehot(leave_onehot_reg),
    .copy_valid(leave_valid_reg),
    .copy_index_flat(leave_index_reg),
    .copy_pred_valid_flat(leave_pred_valid_reg),
    .copy_pred_index_flat(leave_pred_index_reg),
    .copy_succ_valid_flat(leave_succ_valid_reg),
    .copy_succ_index_flat(leave_succ_index_reg),
    .copy_succ_chainable_flat(leave_succ_chainable_reg),
    .copy_tail_flat(leave_tail_reg),
    .bypass_flat(bypass_copy),
    .previous_index_flat(previous_index_copy),
    .entry_pred_valid(entry_pred_valid),
    .entry_pred_index(entry_pred_index),
    .entry_succ_valid(entry_succ_valid),
    .entry_succ_index(entry_succ_index),
    .entry_succ_chainable(entry_succ_chainable),
    .entry_tail(entry_tail)
);
