bind iocb_formal_owner iocb_owner_timely_env #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH)
) u_owner_timely_env (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_alloc_opcode(wt_alloc_opcode),
    .wt_alloc_rtype(wt_alloc_rtype),
    .wt_busy(wt_busy),
    .wt_line_flat(wt_line_flat),
    .wt_may_request(wt_may_request),
    .wt_may_commit(wt_may_commit),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .m_wreq_valid(m_wreq_valid),
    .m_wreq_ready(m_wreq_ready),
    .m_wb_valid(m_wb_valid),
    .m_wb_ready(m_wb_ready),
    .m_wb_credits(m_wb_credits),
    .s_wrsp_valid(s_wrsp_valid),
    .s_wrsp_index(s_wrsp_index),
    .s_wdat_valid(s_wdat_valid),
    .s_wdat_index(s_wdat_index),
    .s_wregrant_valid(s_wregrant_valid),
    .s_wregrant_index(s_wregrant_index),
    .filling({
      u_owner_home_env.g_tracker[3].filling,
      u_owner_home_env.g_tracker[2].filling,
      u_owner_home_env.g_tracker[1].filling,
      u_owner_home_env.g_tracker[0].filling
    }),
    .asked({
      u_owner_home_env.g_tracker[3].asked,
      u_owner_home_env.g_tracker[2].asked,
      u_owner_home_env.g_tracker[1].asked,
      u_owner_home_env.g_tracker[0].asked
    }),
    .retried({
      u_owner_home_env.g_tracker[3].retried,
      u_owner_home_env.g_tracker[2].retried,
      u_owner_home_env.g_tracker[1].retried,
      u_owner_home_env.g_tracker[0].retried
    }),
    .holding({
      u_owner_home_env.g_tracker[3].holding,
      u_owner_home_env.g_tracker[2].holding,
      u_owner_home_env.g_tracker[1].holding,
      u_owner_home_env.g_tracker[0].holding
    }),
    .going()
);

bind iocb_formal_owner iocb_owner_progress_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_owner_progress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state_flat({
      u_write_tracker.g_tracker[3].u_entry.state_reg,
      u_write_tracker.g_tracker[2].u_entry.state_reg,
      u_write_tracker.g_tracker[1].u_entry.state_reg,
      u_write_tracker.g_tracker[0].u_entry.state_reg
    }),
    .device({
      u_write_tracker.g_tracker[3].u_entry.device_reg,
      u_write_tracker.g_tracker[2].u_entry.device_reg,
      u_write_tracker.g_tracker[1].u_entry.device_reg,
      u_write_tracker.g_tracker[0].u_entry.device_reg
    }),
    .atomic({
      u_write_tracker.g_tracker[3].u_entry.atomic_reg != 0,
      u_write_tracker.g_tracker[2].u_entry.atomic_reg != 0,
      u_write_tracker.g_tracker[1].u_entry.atomic_reg != 0,
      u_write_tracker.g_tracker[0].u_entry.atomic_reg != 0
    }),
    .wt_busy(wt_busy),
    .holding({
      u_owner_home_env.g_tracker[3].holding,
      u_owner_home_env.g_tracker[2].holding,
      u_owner_home_env.g_tracker[1].holding,
      u_owner_home_env.g_tracker[0].holding
    }),
    .going(u_owner_timely_env.going)
);

bind iocb_formal_owner iocb_owner_progress_helpers u_owner_progress_helpers (
    .clk(clk),
    .rst_n(rst_n),
    .order_storage({
      u_write_tracker.u_writeback.u_order_queue.storage_reg[5],
      u_write_tracker.u_writeback.u_order_queue.storage_reg[4],
      u_write_tracker.u_writeback.u_order_queue.storage_reg[3],
      u_write_tracker.u_writeback.u_order_queue.storage_reg[2],
      u_write_tracker.u_writeback.u_order_queue.storage_reg[1],
      u_write_tracker.u_writeback.u_order_queue.storage_reg[0]
    }),
    .order_read_pointer(u_write_tracker.u_writeback.u_order_queue.read_pointer_reg),
    .order_write_pointer(u_write_tracker.u_writeback.u_order_queue.write_pointer_reg),
    .order_count(u_write_tracker.u_writeback.u_order_queue.count_reg),
    .order_flags({
      u_write_tracker.u_writeback.u_order_queue.m_valid_reg,
      u_write_tracker.u_writeback.u_order_queue.s_ready_reg
    }),
    .normal_count(u_write_tracker.u_writeback.u_normal_queue.count_reg),
    .reserved_count(u_write_tracker.u_writeback.u_reserved_queue.count_reg),
    .reserved_read_pointer(u_write_tracker.u_writeback.u_reserved_queue.read_pointer_reg),
    .reserved_write_pointer(u_write_tracker.u_writeback.u_reserved_queue.write_pointer_reg),
    .reserved_flags({
      u_write_tracker.u_writeback.u_reserved_queue.m_valid_reg,
      u_write_tracker.u_writeback.u_reserved_queue.s_ready_reg
    })
);
