bind iocb_formal_rbeat iocb_rbeat_env #(
    .R_BURSTS(R_BURSTS)
) u_rbeat_env (
    .clk(clk),
    .s_start_valid(s_start_valid),
    .s_start_burst(s_start_burst),
    .owed_flat(u_resp_rob_rbeat.u_rbeat_checker.owed_flat)
);

bind iocb_formal_rbeat iocb_rbeat_pipe_checker #(
    .ID_WIDTH(ID_WIDTH),
    .R_BURSTS(R_BURSTS)
) u_rbeat_pipe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .owed_flat(u_resp_rob_rbeat.u_rbeat_checker.owed_flat),
    .burst_id_flat(u_resp_rob_rbeat.u_rbeat_checker.id_flat),
    .active(u_resp_rob_rbeat.active_reg),
    .active_burst(u_resp_rob_rbeat.burst_reg),
    .active_id(u_resp_rob_rbeat.id_reg),
    .active_left(u_resp_rob_rbeat.left_reg),
    .out_valid(u_resp_rob_rbeat.out_valid_reg),
    .out_burst(u_resp_rob_rbeat.out_burst_reg),
    .out_id(u_resp_rob_rbeat.out_id_reg),
    .out_last(u_resp_rob_rbeat.out_last_reg),
    .fifo_count(u_resp_rob_rbeat.u_out_fifo.count_reg),
    .fifo_read_pointer(u_resp_rob_rbeat.u_out_fifo.read_pointer_reg),
    .fifo_write_pointer(u_resp_rob_rbeat.u_out_fifo.write_pointer_reg),
    .fifo_burst_flat({
      u_resp_rob_rbeat.u_out_fifo.storage_reg[2][FIFO_BURST_BIT+:R_INDEX_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[1][FIFO_BURST_BIT+:R_INDEX_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[0][FIFO_BURST_BIT+:R_INDEX_WIDTH]
    }),
    .fifo_id_flat({
      u_resp_rob_rbeat.u_out_fifo.storage_reg[2][FIFO_ID_BIT+:ID_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[1][FIFO_ID_BIT+:ID_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[0][FIFO_ID_BIT+:ID_WIDTH]
    }),
    .fifo_last({
      u_resp_rob_rbeat.u_out_fifo.storage_reg[2][DATA_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[1][DATA_WIDTH],
      u_resp_rob_rbeat.u_out_fifo.storage_reg[0][DATA_WIDTH]
    })
);
