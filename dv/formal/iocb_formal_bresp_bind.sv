bind iocb_formal_bresp iocb_bresp_env #(
    .B_BURSTS(B_BURSTS)
) u_bresp_env (
    .clk(clk),
    .wt_bdone_valid(wt_bdone_valid),
    .wt_bdone_bidx(wt_bdone_bidx),
    .bar_bdone_valid(bar_bdone_valid),
    .bar_bdone_bidx(bar_bdone_bidx),
    .remaining_flat({
      u_resp_rob_bresp.u_bresp_checker.g_entry[3].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[2].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[1].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[0].remaining
    })
);

bind iocb_formal_bresp iocb_bresp_lines_checker #(
    .B_BURSTS(B_BURSTS)
) u_bresp_lines_checker (
    .clk(clk),
    .rst_n(rst_n),
    .live(u_resp_rob_bresp.u_bresp_checker.live),
    .lines_flat({
      u_resp_rob_bresp.g_entry[3].lines_reg,
      u_resp_rob_bresp.g_entry[2].lines_reg,
      u_resp_rob_bresp.g_entry[1].lines_reg,
      u_resp_rob_bresp.g_entry[0].lines_reg
    }),
    .remaining_flat({
      u_resp_rob_bresp.u_bresp_checker.g_entry[3].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[2].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[1].remaining,
      u_resp_rob_bresp.u_bresp_checker.g_entry[0].remaining
    })
);

bind iocb_formal_bresp iocb_bresp_chain_checker #(
    .ID_WIDTH(ID_WIDTH),
    .B_BURSTS(B_BURSTS)
) u_bresp_chain_checker (
    .clk(clk),
    .rst_n(rst_n),
    .live(u_resp_rob_bresp.u_bresp_checker.live),
    .older_flat(u_resp_rob_bresp.u_bresp_checker.older_flat),
    .id_flat(u_resp_rob_bresp.u_bresp_checker.id_flat),
    .tail({
      u_resp_rob_bresp.g_entry[3].tail_reg,
      u_resp_rob_bresp.g_entry[2].tail_reg,
      u_resp_rob_bresp.g_entry[1].tail_reg,
      u_resp_rob_bresp.g_entry[0].tail_reg
    }),
    .successor_valid(u_resp_rob_bresp.successor_valid),
    .successor_flat(u_resp_rob_bresp.successor_flat)
);
