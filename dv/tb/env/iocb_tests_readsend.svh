// A read waits for the one read-lane credit while its ordering point passes,
// and must then leave as READ_ONCE. The same holds for a resend after a
// CREDIT_GRANT.
class iocb_test_read_send_credit extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.rreq_credits = 1;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(20);
    for (int round = 0; round < 4; round++) begin
      first_send(test_line(1, 8 * round + 1), test_line(2, 8 * round + 'h31), test_line(3, 8 * round + 'h51));
      resend(test_line(1, 8 * round + 3), test_line(2, 8 * round + 'h33), test_line(3, 8 * round + 'h53));
    end
  endtask

  // Another ID takes the credit, and the home keeps its return.
  task use_credit(bit [41:0] other);
    env.home.hold_credits(HOME_CHANNEL_RREQ);
    env.send(line_burst(0, 3, other, 1));
    wait_event(HOME_LOG_RREQ, other, 1, $sformatf("the read of line %h", other));
  endtask

  task pass_order_point(bit [41:0] blocker, output int commit_cycle);
    env.home.release_grants(blocker);
    wait_event(HOME_LOG_DAT_IN, blocker, 1, $sformatf("the write-back of line %h", blocker));
    commit_cycle = last_cycle(HOME_LOG_DAT_IN, blocker);
    env.wait_cycles(60);
    env.home.release_credits(HOME_CHANNEL_RREQ);
    wait_quiet_bounded("the end of the case");
  endtask

  function void check_late_send(string name, bit [41:0] line, int index, bit allow_retry, int commit_cycle);
    home_event_list requests = events(HOME_LOG_RREQ, line);
    if (requests.size() != index + 1) begin
      env.fail($sformatf("%s: %0d read requests for line %h, expected %0d", name, requests.size(), line, index + 1));
      return;
    end
    if (requests[index].opcode != IOCB_REQ_READ_ONCE || requests[index].allow_retry != allow_retry)
      env.fail($sformatf("%s: read of line %h sent in cycle %0d as opcode %0d allow_retry %0d, expected READ_ONCE",
                         name, line, requests[index].cycle, requests[index].opcode, requests[index].allow_retry));
    if (requests[index].cycle < commit_cycle)
      env.fail($sformatf("%s: read of line %h sent in cycle %0d, before the older write committed in cycle %0d",
                         name, line, requests[index].cycle, commit_cycle));
  endfunction

  task first_send(bit [41:0] blocker, bit [41:0] line, bit [41:0] other);
    int commit_cycle;

    hold_stream(blocker);
    use_credit(other);
    env.send(line_burst(0, 1, line, 1));
    env.wait_cycles(20);
    if (count(HOME_LOG_RREQ, line) != 0) env.fail($sformatf("read of line %h sent without a credit", line));
    pass_order_point(blocker, commit_cycle);
    check_late_send("first send", line, 0, 1, commit_cycle);
  endtask

  task resend(bit [41:0] blocker, bit [41:0] line, bit [41:0] other);
    int             commit_cycle;
    home_event_list requests;

    env.home.retry_next(line);
    env.home.hold_credit_grant(line);
    hold_stream(blocker);
    env.send(line_burst(0, 1, line, 1));
    wait_event(HOME_LOG_RSP_OUT, line, 1, "the RETRY of the watched read", IOCB_RSP_RETRY);
    env.wait_cycles(10);
    use_credit(other);
    env.home.release_credit_grant(line);
    env.wait_cycles(20);
    if (count(HOME_LOG_RREQ, line) != 1) env.fail($sformatf("read of line %h sent again without a credit", line));
    pass_order_point(blocker, commit_cycle);
    requests = events(HOME_LOG_RREQ, line);
    if (requests.size() > 0 && requests[0].opcode != IOCB_REQ_READ_WATCHED)
      env.fail($sformatf("resend: first read of line %h was not watched", line));
    check_late_send("resend", line, 1, 0, commit_cycle);
  endtask
endclass
