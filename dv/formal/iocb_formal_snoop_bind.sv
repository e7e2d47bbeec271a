bind iocb_formal_port iocb_snoop_count_checker #(
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_snoop_count_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snoop_owed(u_fabric_port.u_credits.snoop_owed_reg),
    .snoop_home(u_fabric_port.u_credits.snoop_home_reg),
    .engine_input_valid(snp_valid),
    .stage_valid(u_snoop_engine.stage_valid_reg),
    .parked_valid(u_snoop_engine.parked_valid_reg),
    .queue_count(u_snoop_engine.queue_count_reg),
    .link_active(u_fabric_port.link_active),
    .rsp_count(u_fabric_port.u_credits.rsp_count_reg)
);

bind iocb_formal_port iocb_snoop_answer_checker #(
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_snoop_answer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .park(u_snoop_engine.park),
    .free_slot(u_snoop_engine.free_slot),
    .parked_valid(u_snoop_engine.parked_valid_reg),
    .parked_older(u_snoop_engine.parked_older_reg),
    .answer_request(u_snoop_engine.answer_request),
    .commit_match(u_snoop_engine.commit_match),
    .push_commit(u_snoop_engine.push_commit),
    .push_decision(u_snoop_engine.push_decision),
    .write_pointer(u_snoop_engine.write_pointer_reg),
    .decision_pointer(u_snoop_engine.decision_pointer),
    .read_pointer(u_snoop_engine.read_pointer_reg),
    .queue_count(u_snoop_engine.queue_count_reg)
);

bind iocb_formal_port iocb_parked_slots_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_parked_slots_checker (
    .clk(clk),
    .rst_n(rst_n),
    .parked_valid(u_snoop_engine.parked_valid_reg),
    .parked_done(u_snoop_engine.parked_done_reg),
    .parked_extra(u_snoop_engine.parked_extra_reg),
    .parked_age_flat(u_snoop_answer_checker.parked_age_flat),
    .parked_tracker_flat({
      u_snoop_engine.parked_tracker_reg[7],
      u_snoop_engine.parked_tracker_reg[6],
      u_snoop_engine.parked_tracker_reg[5],
      u_snoop_engine.parked_tracker_reg[4],
      u_snoop_engine.parked_tracker_reg[3],
      u_snoop_engine.parked_tracker_reg[2],
      u_snoop_engine.parked_tracker_reg[1],
      u_snoop_engine.parked_tracker_reg[0]
    }),
    .hold_valid(snp_hold_valid),
    .hold_index(snp_hold_index)
);

bind iocb_formal_port iocb_port_tracker_env #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_port_tracker_env (
    .clk(clk),
    .rst_n(rst_n),
    .snp_hold_valid(snp_hold_valid),
    .snp_hold_index(snp_hold_index),
    .parked_waiting(u_snoop_engine.parked_valid_reg & ~u_snoop_engine.parked_done_reg),
    .parked_age_flat(u_snoop_answer_checker.parked_age_flat),
    .commit_seen(u_snoop_engine.commit_seen),
    .wb_valid(wb_valid),
    .wb_ready(wb_ready),
    .wb_reserved(wb_reserved)
);
