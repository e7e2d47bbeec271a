bind iocb_formal_rbeat iocb_rbeat_env #(
    .R_BURSTS(R_BURSTS)
) u_rbeat_env (
    .clk(clk),
    .s_start_valid(s_start_valid),
    .s_start_burst(s_start_burst),
    .owed_flat(u_resp_rob_rbeat.u_rbeat_checker.owed_flat)
);
