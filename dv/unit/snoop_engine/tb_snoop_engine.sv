module tb_snoop_engine #(
    parameter WRITE_TRACKERS = 8,
    parameter READ_TRACKERS = 8,
    parameter SNOOP_DEPTH = 8
);

  `include "iocb_defs.vh"

  localparam ADDR_WIDTH = 48;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam int ANSWER_BOUND = 24;  // snoop in to response out, at the top-level ports
  localparam int PORT_STAGES = 2;  // fabric port registers, one each way
  localparam int DECISION_DELAY = 1;  // stage two decides in the cycle after arrival
  localparam longint REUSE_GAP = 3;  // cycles before a freed tracker is offered again
  localparam longint ACK_GAP = 3;  // cycles from a grant to the first snoop of its line
  localparam longint QUEUE_WAIT_LIMIT = 2 * SNOOP_DEPTH + 2;
  localparam int MAX_ERRORS = 20;
  localparam int OLDEST_STREAM = 20;  // snoops that park behind the held one
  localparam longint LINE_A = 'h0100;
  localparam longint LINE_B = 'h0101;
  localparam longint LINE_C = 'h0102;
  localparam longint LINE_D = 'h0103;
  localparam longint LINE_FAR = 'h2_0000_0100;  // differs from LINE_A in high bits only
  localparam longint LINE_POOL = 'h4000;
  localparam logic [IOCB_FAB_OPCODE_WIDTH-1:0] SNP_UNDEFINED = 4'h7;

  typedef enum int {
    WRITE_FREE,
    WRITE_ASKING,
    WRITE_GRANTED
  } write_state_t;

  typedef struct {
    logic [IOCB_FAB_OPCODE_WIDTH-1:0] opcode;
    logic [IOCB_SNOOP_ID_WIDTH-1:0] id;
    logic [IOCB_HOME_WIDTH-1:0] home;
    longint line;
    longint sent;
  } snoop_t;

  typedef struct {
    logic [IOCB_FAB_OPCODE_WIDTH-1:0] opcode;
    logic [IOCB_SNOOP_ID_WIDTH-1:0] id;
    logic [IOCB_HOME_WIDTH-1:0] home;
    bit held;
    longint line;
    longint sent;
    longint queued;
  } answer_t;

  typedef struct {
    answer_t answer;
    int tracker;
    bit committed;
  } parked_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic s_snp_valid;
  logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_snp_opcode;
  logic [IOCB_SNOOP_ID_WIDTH-1:0] s_snp_id;
  logic [IOCB_HOME_WIDTH-1:0] s_snp_home;
  logic [LINE_ADDR_WIDTH-1:0] s_snp_line;
  logic [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  logic [WRITE_TRACKERS-1:0] wt_busy;
  logic [WRITE_TRACKERS-1:0] wt_holdable;
  logic [WRITE_TRACKERS-1:0] wt_releasable;
  logic wt_commit_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_commit_index;
  logic [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  logic [READ_TRACKERS-1:0] rt_watched;
  logic snp_release_valid;
  logic [WT_INDEX_WIDTH-1:0] snp_release_index;
  logic snp_hold_valid;
  logic [WT_INDEX_WIDTH-1:0] snp_hold_index;
  logic [READ_TRACKERS-1:0] snp_mark;
  logic m_snprsp_valid;
  logic m_snprsp_ready;
  logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_snprsp_opcode;
  logic [IOCB_SNOOP_ID_WIDTH-1:0] m_snprsp_id;
  logic [IOCB_HOME_WIDTH-1:0] m_snprsp_home;
  logic snp_retire_valid;
  logic snp_retire_held;

  iocb_snoop_engine #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .SNOOP_DEPTH(SNOOP_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_snp_valid(s_snp_valid),
      .s_snp_opcode(s_snp_opcode),
      .s_snp_id(s_snp_id),
      .s_snp_home(s_snp_home),
      .s_snp_line(s_snp_line),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_holdable(wt_holdable),
      .wt_releasable(wt_releasable),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_index(wt_commit_index),
      .rt_line_flat(rt_line_flat),
      .rt_watched(rt_watched),
      .snp_release_valid(snp_release_valid),
      .snp_release_index(snp_release_index),
      .snp_hold_valid(snp_hold_valid),
      .snp_hold_index(snp_hold_index),
      .snp_mark(snp_mark),
      .m_snprsp_valid(m_snprsp_valid),
      .m_snprsp_ready(m_snprsp_ready),
      .m_snprsp_opcode(m_snprsp_opcode),
      .m_snprsp_id(m_snprsp_id),
      .m_snprsp_home(m_snprsp_home),
      .snp_retire_valid(snp_retire_valid),
      .snp_retire_held(snp_retire_held)
  );

  // WRITE TRACKER MODEL
  write_state_t write_state[WRITE_TRACKERS];
  longint write_line[WRITE_TRACKERS];
  bit write_holdable[WRITE_TRACKERS];
  bit write_parked[WRITE_TRACKERS];
  longint write_parked_at[WRITE_TRACKERS];
  longint write_age[WRITE_TRACKERS];
  longint write_granted_at[WRITE_TRACKERS];
  longint write_freed_at[WRITE_TRACKERS];

  // READ TRACKER MODEL
  bit read_busy[READ_TRACKERS];
  longint read_line[READ_TRACKERS];
  bit read_watched[READ_TRACKERS];
  longint read_since[READ_TRACKERS];
  longint read_freed_at[READ_TRACKERS];
  int read_marks[READ_TRACKERS];

  // REFERENCE ENGINE
  snoop_t source[$];
  bit staged_valid;
  snoop_t staged;
  bit [WRITE_TRACKERS-1:0] staged_write_hits;
  bit [READ_TRACKERS-1:0] staged_read_hits;
  answer_t expected[$];
  bit parked_valid[WRITE_TRACKERS];  // write has a parked snoop and has not committed
  parked_t parked[$];  // in the order of parking
  int snoops_inside;
  int outstanding[longint];  // snoops per line, from send to response

  // KNOBS
  int commit_force;  // tracker index to commit this cycle, or -1
  bit commit_parked;
  int parked_delay;
  int random_commit_percent;
  int ready_percent;
  bit check_bound;

  // COUNTS
  longint cycle;
  int errors;
  longint checks;
  int next_id;
  longint next_age;
  longint holds;
  longint releases;
  longint marks;
  longint answers_invalid;
  longint answers_released;
  longint answers_held;
  longint answers_at_once;
  int worst_latency;

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL snoop_engine: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int percent();
    return $urandom_range(99, 0);
  endfunction

  // MODEL SETUP
  function automatic void clear_model();
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      write_state[t] = WRITE_FREE;
      write_line[t] = LINE_POOL + 'h1000 + longint'(t);
      write_holdable[t] = 1'b0;
      write_parked[t] = 1'b0;
      write_parked_at[t] = 0;
      write_age[t] = 0;
      write_granted_at[t] = -100;
      write_freed_at[t] = -100;
      parked_valid[t] = 1'b0;
    end
    parked.delete();
    for (int r = 0; r < READ_TRACKERS; r++) begin
      read_busy[r] = 1'b0;
      read_line[r] = LINE_POOL + 'h2000 + longint'(r);
      read_watched[r] = 1'b0;
      read_since[r] = 0;
      read_freed_at[r] = -100;
      read_marks[r] = 0;
    end
    source.delete();
    expected.delete();
    outstanding.delete();
    staged_valid = 1'b0;
    snoops_inside = 0;
    commit_force = -1;
    commit_parked = 1'b1;
    parked_delay = 0;
    random_commit_percent = 0;
    ready_percent = 100;
    check_bound = 1'b1;
  endfunction

  function automatic void grant_write(int index, longint line, bit holdable);
    write_state[index] = WRITE_GRANTED;
    write_line[index] = line;
    write_holdable[index] = holdable;
    write_parked[index] = 1'b0;
    write_age[index] = next_age++;
    write_granted_at[index] = cycle - ACK_GAP;
  endfunction

  function automatic void ask_write(int index, longint line);
    write_state[index] = WRITE_ASKING;
    write_line[index] = line;
    write_holdable[index] = 1'b0;
    write_parked[index] = 1'b0;
    write_age[index] = next_age++;
  endfunction

  function automatic void place_read(int index, longint line, bit watched);
    read_busy[index] = 1'b1;
    read_line[index] = line;
    read_watched[index] = watched;
    read_since[index] = cycle - 1;
  endfunction

  function automatic int send_snoop(logic [IOCB_FAB_OPCODE_WIDTH-1:0] opcode, longint line);
    snoop_t snoop;
    snoop.opcode = opcode;
    snoop.id = IOCB_SNOOP_ID_WIDTH'(next_id);
    snoop.home = IOCB_HOME_WIDTH'($urandom_range(15, 0));
    snoop.line = line;
    snoop.sent = 0;
    next_id++;
    source.push_back(snoop);
    return int'(snoop.id);
  endfunction

  // DRIVE
  function automatic int pick_commit();
    int pick;
    int candidates[$];
    pick = -1;
    if (commit_force >= 0) return commit_force;
    if (commit_parked) begin
      for (int t = 0; t < WRITE_TRACKERS; t++) begin
        if (write_parked[t] && write_parked_at[t] + longint'(parked_delay) <= cycle) begin
          if (pick < 0 || write_age[t] < write_age[pick]) pick = t;
        end
      end
      if (pick >= 0) return pick;
    end
    if (percent() < random_commit_percent) begin
      for (int t = 0; t < WRITE_TRACKERS; t++) begin
        if (write_state[t] == WRITE_GRANTED && write_holdable[t] && !write_parked[t]) begin
          candidates.push_back(t);
        end
      end
      if (candidates.size() > 0) pick = candidates[$urandom_range(candidates.size() - 1, 0)];
    end
    return pick;
  endfunction

  function automatic void drive(int commit);
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      wt_line_flat[t*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] = LINE_ADDR_WIDTH'(write_line[t]);
      wt_busy[t] = write_state[t] != WRITE_FREE;
      wt_holdable[t] = write_state[t] == WRITE_GRANTED && write_holdable[t];
      wt_releasable[t] = write_state[t] == WRITE_GRANTED && !write_holdable[t];
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      rt_line_flat[r*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] = LINE_ADDR_WIDTH'(read_line[r]);
      rt_watched[r] = read_busy[r] && read_watched[r];
    end
    wt_commit_valid = commit >= 0;
    wt_commit_index = WT_INDEX_WIDTH'(commit < 0 ? 0 : commit);

    s_snp_valid = 1'b0;
    if (source.size() > 0 && snoops_inside < SNOOP_DEPTH) begin
      source[0].sent = cycle;
      s_snp_valid = 1'b1;
      s_snp_opcode = source[0].opcode;
      s_snp_id = source[0].id;
      s_snp_home = source[0].home;
      s_snp_line = LINE_ADDR_WIDTH'(source[0].line);
    end

    m_snprsp_ready = percent() < ready_percent;
  endfunction

  // CHECK ONE CYCLE
  // Runs in the middle of the cycle, once the outputs have settled. The
  // reference decides the staged snoop from what the trackers show now.
  bit event_hold;
  int event_hold_index;
  bit event_release;
  int event_release_index;
  bit [READ_TRACKERS-1:0] event_marks;
  int event_commit;

  function automatic void check_cycle(int commit);
    bit known;
    int granted;
    bit expect_hold;
    bit expect_park;
    bit expect_release;
    bit mark_enable;
    bit [READ_TRACKERS-1:0] expect_marks;
    answer_t answer;
    answer_t head;
    int latency;
    int oldest;

    // reference decision
    expect_hold = 1'b0;
    expect_park = 1'b0;
    expect_release = 1'b0;
    expect_marks = '0;
    granted = -1;
    if (staged_valid) begin
      known = staged.opcode == IOCB_SNP_INVALIDATE || staged.opcode == IOCB_SNP_SHARE;
      for (int t = 0; t < WRITE_TRACKERS; t++) begin
        if (staged_write_hits[t] && write_state[t] == WRITE_GRANTED) begin
          if (granted >= 0) fail($sformatf("testbench: line %0h granted to two writes", staged.line));
          granted = t;
        end
      end
      if (!known) granted = -1;
      answer.id = staged.id;
      answer.home = staged.home;
      answer.line = staged.line;
      answer.sent = staged.sent;
      answer.queued = cycle;
      answer.held = 1'b0;
      answer.opcode = IOCB_RSP_SNOOP_INVALID;
      // A write with a parked snoop parks the next one without a second hold.
      if (granted >= 0 && write_holdable[granted]) begin
        expect_park = commit != granted;
        expect_hold = expect_park && !parked_valid[granted];
        if (!expect_park) answers_at_once++;
      end else if (granted >= 0) begin
        expect_release = 1'b1;
        answer.opcode = IOCB_RSP_SNOOP_RELEASED;
      end
      mark_enable = known && (staged.opcode == IOCB_SNP_INVALIDATE || expect_release);
      for (int r = 0; r < READ_TRACKERS; r++) begin
        expect_marks[r] = mark_enable && staged_read_hits[r] && read_busy[r] && read_watched[r];
      end
    end

    expect_true(snp_hold_valid == expect_hold,
                $sformatf("hold %0b, expected %0b (snoop %0d)", snp_hold_valid, expect_hold, staged.id));
    if (expect_hold && snp_hold_valid) begin
      expect_true(int'(snp_hold_index) == granted,
                  $sformatf("hold names write %0d, expected %0d", snp_hold_index, granted));
    end
    expect_true(snp_release_valid == expect_release,
                $sformatf("release %0b, expected %0b (snoop %0d)", snp_release_valid, expect_release,
                          staged.id));
    if (expect_release && snp_release_valid) begin
      expect_true(int'(snp_release_index) == granted,
                  $sformatf("release names write %0d, expected %0d", snp_release_index, granted));
    end
    expect_true(snp_mark == expect_marks,
                $sformatf("marks %h, expected %h (snoop %0d)", snp_mark, expect_marks, staged.id));

    // responses leaving now
    if (m_snprsp_valid && m_snprsp_ready) begin
      if (expected.size() == 0) begin
        fail($sformatf("unexpected response %0d for snoop %0d", m_snprsp_opcode, m_snprsp_id));
      end else begin
        head = expected.pop_front();
        expect_true(m_snprsp_opcode == head.opcode && m_snprsp_id == head.id
                    && m_snprsp_home == head.home,
                    $sformatf("response %0d id %0d home %0d, expected %0d id %0d home %0d",
                              m_snprsp_opcode, m_snprsp_id, m_snprsp_home, head.opcode, head.id,
                              head.home));
        expect_true(snp_retire_valid && snp_retire_held == head.held,
                    $sformatf("retire %0b held %0b for snoop %0d, expected held %0b",
                              snp_retire_valid, snp_retire_held, head.id, head.held));
        latency = int'(cycle - head.sent) + PORT_STAGES;
        if (latency > worst_latency) worst_latency = latency;
        if (check_bound) begin
          expect_true(latency <= ANSWER_BOUND,
                      $sformatf("snoop %0d answered after %0d cycles", head.id, latency));
        end
        if (head.opcode == IOCB_RSP_SNOOP_RELEASED) answers_released++;
        else if (head.held) answers_held++;
        else answers_invalid++;
        outstanding[head.line]--;
        if (outstanding[head.line] == 0) outstanding.delete(head.line);
      end
    end else begin
      expect_true(!snp_retire_valid, "retire without a response handshake");
    end
    if (expected.size() > 0 && m_snprsp_ready && ready_percent == 100) begin
      expect_true(cycle - expected[0].queued <= QUEUE_WAIT_LIMIT,
                  $sformatf("answer to snoop %0d waits since cycle %0d", expected[0].id,
                            expected[0].queued));
    end

    // answers decided now, the oldest committed parked snoop first
    if (commit >= 0 && parked_valid[commit]) begin
      foreach (parked[position]) begin
        if (parked[position].tracker == commit) parked[position].committed = 1'b1;
      end
      parked_valid[commit] = 1'b0;
    end
    oldest = -1;
    foreach (parked[position]) begin
      if (oldest < 0 && parked[position].committed) oldest = position;
    end
    if (oldest >= 0) begin
      head = parked[oldest].answer;
      head.queued = cycle;
      expected.push_back(head);
      parked.delete(oldest);
    end
    if (staged_valid) begin
      if (expect_park) begin
        answer.held = expect_hold;
        parked.push_back('{answer, granted, 1'b0});
        parked_valid[granted] = 1'b1;
      end else begin
        expected.push_back(answer);
      end
    end

    event_hold = snp_hold_valid;
    event_hold_index = int'(snp_hold_index);
    event_release = snp_release_valid;
    event_release_index = int'(snp_release_index);
    event_marks = snp_mark;
    event_commit = commit;

    // stage one of the snoop arriving now
    staged_valid = s_snp_valid;
    if (s_snp_valid) begin
      staged = source.pop_front();
      snoops_inside++;
      if (outstanding.exists(staged.line)) outstanding[staged.line]++;
      else outstanding[staged.line] = 1;
      for (int t = 0; t < WRITE_TRACKERS; t++) begin
        staged_write_hits[t] = write_line[t] == staged.line;
      end
      for (int r = 0; r < READ_TRACKERS; r++) begin
        staged_read_hits[r] = read_line[r] == staged.line;
      end
    end
    if (snp_retire_valid) snoops_inside--;
  endfunction

  // APPLY THE CYCLE TO THE TRACKERS
  function automatic void apply_events();
    if (event_commit >= 0) begin
      write_state[event_commit] = WRITE_FREE;
      write_parked[event_commit] = 1'b0;
      write_freed_at[event_commit] = cycle;
    end
    if (event_hold) begin
      holds++;
      write_parked[event_hold_index] = 1'b1;
      write_parked_at[event_hold_index] = cycle + 1;
    end
    if (event_release) begin
      releases++;
      write_state[event_release_index] = WRITE_ASKING;
      write_holdable[event_release_index] = 1'b0;
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (event_marks[r]) begin
        marks++;
        read_marks[r]++;
      end
    end
  endfunction

  // One clock cycle. Entered one step after the rising edge, and the model
  // may be changed before the call.
  task automatic step();
    int commit;
    commit = pick_commit();
    commit_force = -1;
    drive(commit);
    #4;
    check_cycle(commit);
    @(posedge clk);
    #1;
    apply_events();
    cycle++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit engine_empty();
    return source.size() == 0 && !staged_valid && expected.size() == 0 && parked.size() == 0
        && snoops_inside == 0;
  endfunction

  task automatic drain(string name);
    int waited;
    waited = 0;
    while (!engine_empty() && waited < 400) begin
      step();
      waited++;
    end
    expect_true(engine_empty(), $sformatf("%s: snoops still inside after %0d cycles", name, waited));
    run(2);
  endtask

  task automatic reset_engine();
    rst_n = 1'b0;
    clear_model();
    drive(-1);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // COUNT SNAPSHOTS
  longint mark_base;
  longint hold_base;
  longint release_base;

  function automatic void snapshot();
    mark_base = marks;
    hold_base = holds;
    release_base = releases;
  endfunction

  function automatic void expect_counts(string name, int hold_count, int release_count,
                                        int mark_count);
    expect_true(holds - hold_base == longint'(hold_count),
                $sformatf("%s: %0d holds, expected %0d", name, holds - hold_base, hold_count));
    expect_true(releases - release_base == longint'(release_count),
                $sformatf("%s: %0d releases, expected %0d", name, releases - release_base,
                          release_count));
    expect_true(marks - mark_base == longint'(mark_count),
                $sformatf("%s: %0d marks, expected %0d", name, marks - mark_base, mark_count));
  endfunction

  // DIRECTED CASES
  task automatic case_hold();
    reset_engine();
    snapshot();
    grant_write(1, LINE_A, 1'b1);
    parked_delay = 6;
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    run(4);
    expect_true(expected.size() == 0 && parked_valid[1], "hold: snoop not parked on write 1");
    drain("hold");
    expect_counts("hold", 1, 0, 0);
    expect_true(answers_held > 0, "hold: no held answer");
  endtask

  task automatic case_release();
    reset_engine();
    snapshot();
    grant_write(2, LINE_B, 1'b0);
    place_read(3, LINE_B, 1'b1);
    place_read(4, LINE_B, 1'b0);
    place_read(5, LINE_C, 1'b1);
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    drain("release");
    expect_counts("release", 0, 1, 1);
    expect_true(read_marks[3] == 1 && read_marks[4] == 0 && read_marks[5] == 0,
                "release: wrong reads marked");
    expect_true(write_state[2] == WRITE_ASKING, "release: write 2 still granted");
  endtask

  task automatic case_miss();
    reset_engine();
    snapshot();
    ask_write(0, LINE_C);
    grant_write(1, LINE_D, 1'b1);
    place_read(0, LINE_C, 1'b1);
    place_read(1, LINE_C, 1'b0);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_C));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_A));
    drain("miss");
    expect_counts("miss", 0, 0, 1);
    expect_true(read_marks[0] == 1 && read_marks[1] == 0, "miss: wrong reads marked");
  endtask

  // Marks for every snoop type and outcome on one watched read.
  task automatic case_marks();
    int expected_marks[4];
    logic [IOCB_FAB_OPCODE_WIDTH-1:0] opcode;
    bit holdable;
    expected_marks = '{1, 1, 0, 1};
    for (int variant = 0; variant < 4; variant++) begin
      opcode = (variant < 2) ? IOCB_SNP_INVALIDATE : IOCB_SNP_SHARE;
      holdable = (variant % 2) == 0;
      reset_engine();
      snapshot();
      grant_write(0, LINE_A, holdable);
      place_read(2, LINE_A, 1'b1);
      void'(send_snoop(opcode, LINE_A));
      drain("marks");
      expect_counts($sformatf("marks variant %0d", variant), int'(holdable), int'(!holdable),
                    expected_marks[variant]);
    end

    reset_engine();
    snapshot();
    place_read(0, LINE_B, 1'b1);
    place_read(1, LINE_B, 1'b1);
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    drain("share on reads");
    expect_counts("share on reads", 0, 0, 0);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_B));
    drain("invalidate on reads");
    expect_counts("invalidate on reads", 0, 0, 2);
  endtask

  task automatic case_commit_in_decision();
    reset_engine();
    snapshot();
    grant_write(3, LINE_A, 1'b1);
    place_read(0, LINE_A, 1'b1);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    run(DECISION_DELAY);
    commit_force = 3;
    step();
    drain("commit in decision cycle");
    expect_counts("commit in decision cycle", 0, 0, 1);
    expect_true(answers_at_once > 0, "commit in decision cycle: not answered at once");
  endtask

  // The write is releasable when the snoop is compared and becomes holdable
  // as it is decided, so it must be held, never released.
  task automatic case_holdable_at_decision();
    reset_engine();
    snapshot();
    grant_write(4 % WRITE_TRACKERS, LINE_B, 1'b0);
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    run(DECISION_DELAY);
    write_holdable[4%WRITE_TRACKERS] = 1'b1;
    drain("holdable at decision");
    expect_counts("holdable at decision", 1, 0, 0);

    reset_engine();
    snapshot();
    grant_write(4 % WRITE_TRACKERS, LINE_B, 1'b0);
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    run(DECISION_DELAY);
    write_holdable[4%WRITE_TRACKERS] = 1'b1;
    commit_force = 4 % WRITE_TRACKERS;
    step();
    drain("holdable and committed at decision");
    expect_counts("holdable and committed at decision", 0, 0, 0);
  endtask

  task automatic case_commit_before_decision();
    reset_engine();
    snapshot();
    grant_write(2, LINE_C, 1'b1);
    place_read(1, LINE_C, 1'b1);
    commit_force = 2;
    void'(send_snoop(IOCB_SNP_SHARE, LINE_C));
    drain("commit before decision");
    expect_counts("commit before decision", 0, 0, 0);
  endtask

  task automatic case_same_line_back_to_back();
    reset_engine();
    snapshot();
    grant_write(1, LINE_D, 1'b0);
    place_read(2, LINE_D, 1'b1);
    void'(send_snoop(IOCB_SNP_SHARE, LINE_D));
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_D));
    drain("same line back to back");
    expect_counts("same line back to back", 0, 1, 2);
    expect_true(answers_released > 0, "same line back to back: no release");
  endtask

  task automatic case_parked_not_blocking();
    reset_engine();
    snapshot();
    grant_write(0, LINE_A, 1'b1);
    grant_write(1, LINE_B, 1'b0);
    ask_write(2, LINE_C);
    parked_delay = 30;
    check_bound = 1'b0;
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_C));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_D));
    run(8);
    expect_true(expected.size() == 0 && parked_valid[0],
                $sformatf("parked not blocking: %0d answers still queued", expected.size()));
    expect_true(snoops_inside == 1, "parked not blocking: later snoops not retired");
    drain("parked not blocking");
    expect_counts("parked not blocking", 1, 1, 0);
  endtask

  // Snoops parked together keep their own tracker, ID and home until each
  // write commits, so a later hold must leave earlier parked snoops alone.
  task automatic case_parked_together();
    int writes;
    reset_engine();
    snapshot();
    writes = (WRITE_TRACKERS < SNOOP_DEPTH) ? WRITE_TRACKERS : SNOOP_DEPTH;
    parked_delay = 20;
    check_bound = 1'b0;
    for (int t = 0; t < writes; t++) grant_write(t, LINE_POOL + longint'(t), 1'b1);
    for (int t = 0; t < writes; t++) void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_POOL + longint'(t)));
    run(writes + DECISION_DELAY + 2);
    for (int t = 0; t < writes; t++)
      expect_true(parked_valid[t], $sformatf("parked together: snoop on write %0d not parked", t));
    drain("parked together");
    expect_counts("parked together", writes, 0, 0);
  endtask

  // A full queue of held snoops, committed as the write tracker would, oldest
  // first from the cycle after each hold.
  task automatic case_full_queue_held();
    int writes;
    reset_engine();
    snapshot();
    writes = (WRITE_TRACKERS < SNOOP_DEPTH) ? WRITE_TRACKERS : SNOOP_DEPTH;
    for (int t = 0; t < writes; t++) grant_write(WRITE_TRACKERS - 1 - t, LINE_POOL + longint'(t), 1'b1);
    for (int t = 0; t < writes; t++) void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_POOL + longint'(t)));
    for (int t = writes; t < SNOOP_DEPTH; t++) void'(send_snoop(IOCB_SNP_SHARE, LINE_POOL + 'h100));
    worst_latency = 0;
    drain("full queue held");
    expect_counts("full queue held", writes, 0, 0);
    expect_true(worst_latency <= ANSWER_BOUND,
                $sformatf("full queue held: worst answer %0d cycles", worst_latency));
    $display("full queue of %0d snoops, %0d held: worst answer %0d cycles", SNOOP_DEPTH, writes,
             worst_latency);
  endtask

  // Two snoops of a line parked on one write whose commit is late. Only the
  // first hold reaches the write tracker and only its answer counts as held,
  // but both snoops are answered after the commit.
  task automatic case_second_snoop_parked();
    longint held_before;
    longint invalid_before;
    reset_engine();
    snapshot();
    held_before = answers_held;
    invalid_before = answers_invalid;
    grant_write(3 % WRITE_TRACKERS, LINE_A, 1'b1);
    parked_delay = 8;
    void'(send_snoop(IOCB_SNP_SHARE, LINE_A));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_A));
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    drain("second snoop parked");
    expect_counts("second snoop parked", 1, 0, 0);
    expect_true(answers_held - held_before == 1 && answers_invalid - invalid_before == 2,
                $sformatf("second snoop parked: %0d held and %0d other answers, expected 1 and 2",
                          answers_held - held_before, answers_invalid - invalid_before));
  endtask

  task automatic case_undefined_opcode();
    reset_engine();
    snapshot();
    grant_write(0, LINE_A, 1'b1);
    grant_write(1, LINE_B, 1'b0);
    place_read(0, LINE_A, 1'b1);
    place_read(1, LINE_B, 1'b1);
    void'(send_snoop(SNP_UNDEFINED, LINE_A));
    void'(send_snoop(SNP_UNDEFINED, LINE_B));
    drain("undefined opcode");
    expect_counts("undefined opcode", 0, 0, 0);
  endtask

  // A write allocated to the line while the snoop is in flight is not
  // granted, and a read allocated then is not watched yet.
  task automatic case_allocation_in_flight();
    reset_engine();
    snapshot();
    place_read(3, LINE_FAR, 1'b1);
    grant_write(2, LINE_FAR, 1'b0);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    run(DECISION_DELAY);
    ask_write(0, LINE_A);
    read_busy[2] = 1'b1;
    read_line[2] = LINE_A;
    read_watched[2] = 1'b0;
    read_since[2] = cycle;
    drain("allocation in flight");
    expect_counts("allocation in flight", 0, 0, 0);
  endtask

  task automatic case_response_stall();
    reset_engine();
    snapshot();
    check_bound = 1'b0;
    ready_percent = 0;
    grant_write(0, LINE_A, 1'b1);
    grant_write(1, LINE_B, 1'b0);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_B));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_C));
    run(12);
    expect_true(expected.size() == 3, $sformatf("response stall: %0d answers queued", expected.size()));
    ready_percent = 100;
    drain("response stall");
    expect_counts("response stall", 1, 1, 0);
  endtask

  // Two snoops of line A park on write 0 and the snoop of line C on write 1,
  // in slots 0 to 2. Write 0 commits, then write 1, and from then on a new
  // snoop parks in slot 0 or 1 every cycle and its write commits in the next.
  // The answer of line C must not wait behind these younger snoops.
  task automatic case_oldest_answer_first();
    int stream_trackers;
    int tracker;
    reset_engine();
    snapshot();
    commit_parked = 1'b0;
    worst_latency = 0;
    stream_trackers = WRITE_TRACKERS - 2;
    grant_write(0, LINE_A, 1'b1);
    grant_write(1, LINE_C, 1'b1);
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    void'(send_snoop(IOCB_SNP_SHARE, LINE_A));
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_C));
    for (int n = 0; n < OLDEST_STREAM; n++) begin
      void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_POOL + longint'(n)));
    end

    for (int step_index = 0; step_index < OLDEST_STREAM + 5; step_index++) begin
      if (step_index >= 2 && step_index - 2 < OLDEST_STREAM) begin
        tracker = 2 + (step_index - 2) % stream_trackers;
        grant_write(tracker, LINE_POOL + longint'(step_index) - 2, 1'b1);
      end
      if (step_index == 3) commit_force = 0;
      if (step_index == 4) commit_force = 1;
      if (step_index >= 5) commit_force = 2 + (step_index - 5) % stream_trackers;
      step();
    end
    drain("oldest answer first");
    expect_counts("oldest answer first", 2 + OLDEST_STREAM, 0, 0);
    expect_true(worst_latency <= ANSWER_BOUND,
                $sformatf("oldest answer first: worst answer %0d cycles", worst_latency));
  endtask

  task automatic case_reset_with_parked();
    grant_write(0, LINE_A, 1'b1);
    parked_delay = 1000;
    void'(send_snoop(IOCB_SNP_INVALIDATE, LINE_A));
    run(5);
    expect_true(parked_valid[0], "reset with parked: snoop not parked");
    reset_engine();
    run(10);
    expect_true(!m_snprsp_valid, "reset with parked: answer after reset");
  endtask

  task automatic run_directed();
    case_hold();
    case_release();
    case_miss();
    case_marks();
    case_commit_in_decision();
    case_holdable_at_decision();
    case_commit_before_decision();
    case_same_line_back_to_back();
    case_parked_not_blocking();
    case_parked_together();
    case_full_queue_held();
    case_second_snoop_parked();
    case_undefined_opcode();
    case_allocation_in_flight();
    case_response_stall();
    case_reset_with_parked();
    case_oldest_answer_first();
  endtask

  // RANDOM TRAFFIC
  // The trackers and the home keep the rules the engine relies on: one
  // granted write per line, no grant while its line is snooped, no snoop
  // before the grant acknowledgement, and no reuse of a tracker within two
  // cycles of its release.
  int line_count;

  function automatic longint random_line();
    return LINE_POOL + longint'($urandom_range(line_count - 1, 0));
  endfunction

  function automatic bit line_granted(longint line, int except);
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      if (t != except && write_state[t] == WRITE_GRANTED && write_line[t] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_snooped(longint line);
    if (outstanding.exists(line)) return 1'b1;
    foreach (source[s]) if (source[s].line == line) return 1'b1;
    if (staged_valid && staged.line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void random_trackers();
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      case (write_state[t])
        WRITE_FREE: begin
          if (write_freed_at[t] + REUSE_GAP <= cycle && percent() < 20) ask_write(t, random_line());
        end
        WRITE_ASKING: begin
          if (percent() < 15 && !line_granted(write_line[t], t) && !line_snooped(write_line[t])) begin
            write_state[t] = WRITE_GRANTED;
            write_holdable[t] = percent() < 30;
            write_granted_at[t] = cycle;
          end
        end
        default: begin
          if (!write_holdable[t] && percent() < 8) write_holdable[t] = 1'b1;
        end
      endcase
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (!read_busy[r]) begin
        if (read_freed_at[r] + REUSE_GAP <= cycle && percent() < 20) begin
          read_busy[r] = 1'b1;
          read_line[r] = random_line();
          read_watched[r] = 1'b0;
          read_since[r] = cycle;
        end
      end else if (!read_watched[r] && read_since[r] < cycle && percent() < 30) begin
        read_watched[r] = 1'b1;
      end else if (read_watched[r] && percent() < 5) begin
        read_watched[r] = 1'b0;
      end else if (percent() < 3) begin
        read_busy[r] = 1'b0;
        read_watched[r] = 1'b0;
        read_freed_at[r] = cycle;
      end
    end
  endfunction

  function automatic void random_snoop(int snoop_percent);
    longint line;
    int choice;
    int candidates[$];
    logic [IOCB_FAB_OPCODE_WIDTH-1:0] opcode;
    if (percent() >= snoop_percent || source.size() > 0) return;
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      if (write_state[t] == WRITE_GRANTED && write_granted_at[t] + ACK_GAP <= cycle) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() > 0 && percent() < 60) begin
      line = write_line[candidates[$urandom_range(candidates.size() - 1, 0)]];
    end else begin
      line = random_line();
    end
    if (line_snooped(line)) return;
    for (int t = 0; t < WRITE_TRACKERS; t++) begin
      if (write_state[t] == WRITE_GRANTED && write_line[t] == line
          && write_granted_at[t] + ACK_GAP > cycle) return;
    end
    choice = percent();
    opcode = (choice < 47) ? IOCB_SNP_INVALIDATE : (choice < 94) ? IOCB_SNP_SHARE : SNP_UNDEFINED;
    void'(send_snoop(opcode, line));
  endfunction

  task automatic run_random(int cycles, bit stalls);
    reset_engine();
    line_count = (WRITE_TRACKERS < 16) ? 12 : WRITE_TRACKERS / 2;
    random_commit_percent = 40;
    if (stalls) begin
      ready_percent = 75;
      parked_delay = 2;
      check_bound = 1'b0;
    end
    worst_latency = 0;
    for (int c = 0; c < cycles; c++) begin
      random_trackers();
      random_snoop(70);
      step();
    end
    drain("random");
    $display("random: %0d holds, %0d releases, %0d marks, worst answer %0d cycles", holds, releases,
             marks, worst_latency);
    expect_true(holds > 0 && releases > 0 && marks > 0 && answers_at_once > 0,
                "random: an outcome was never reached");
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    int cycles;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    errors = 0;
    checks = 0;
    cycle = 0;
    next_id = 0;
    next_age = 0;
    holds = 0;
    releases = 0;
    marks = 0;
    answers_invalid = 0;
    answers_released = 0;
    answers_held = 0;
    answers_at_once = 0;
    worst_latency = 0;
    event_commit = -1;
    event_hold = 1'b0;
    event_release = 1'b0;
    event_marks = '0;
    clk = 1'b0;
    #1;

    case (test)
      "directed": run_directed();
      "random": run_random(cycles, 1'b0);
      "random_stall": run_random(cycles, 1'b1);
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("answers: %0d invalid, %0d released, %0d held, %0d at once in the decision cycle",
             answers_invalid, answers_released, answers_held, answers_at_once);
    if (errors == 0) begin
      $display("PASS snoop_engine %s, %0d checks in %0d cycles", test, checks, cycle);
    end else begin
      $display("FAIL snoop_engine %s, %0d errors", test, errors);
    end
    $finish;
  end

  always #5 clk = ~clk;

endmodule
