module tb_write_tracker #(
    parameter WRITE_TRACKERS = 8,
    parameter READ_TRACKERS = 8,
    parameter B_BURSTS = 16
);

  `include "iocb_defs.vh"

  // Index and code fields are widened to int all through the scoreboard.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam ADDR_WIDTH = 48;
  localparam ID_WIDTH = 8;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;
  localparam int N = WRITE_TRACKERS;
  localparam int SNOOP_DEPTH = 8;
  localparam int DATA_CREDITS = 16;  // data-out credits the home gives
  localparam int HOLD_BOUND = 12;  // cycles from snp_hold to its commit
  localparam int STALL_LIMIT = 4000;  // cycles without a retire that count as a hang
  localparam int MAX_ERRORS = 20;
  localparam longint LINE_POOL = 'h1000;

  typedef enum int {
    PH_IDLE,
    PH_FILL,
    PH_ASK,
    PH_SENT,
    PH_RETRIED,
    PH_RESEND,
    PH_GRANTED,
    PH_COMMITTED,
    PH_DEV_WAIT,
    PH_DEV_SENT,
    PH_DEV_DONE,
    PH_ATOMIC_WAIT,
    PH_ATOMIC_SENT,
    PH_ATOMIC_DONE
  } phase_t;

  typedef struct {
    int stream;
    bit relaxed;
    longint line;
    bit [1:0] rtype;
    bit nosnoop;
    bit poison;
    int mask_kind;  // 0 full, 1 partial, 2 empty
    int name;
    bit [3:0] atomic;  // AxUSER opcode of a far atomic, zero for a write
    bit [63:0] operand_mask;
  } line_item_t;

  typedef struct {
    int due;
    int kind;  // 0 response, 1 data, 2 regrant
    bit [3:0] opcode;
    int index;
    bit [1:0] error;
    bit poison;
    bit [511:0] data;
    bit bogus;  // not expected by the tracker, dropped as a protocol error
  } message_t;

  typedef struct {
    int index;
    bit reserved;
    longint line;
    bit [3:0] home;
    bit [3:0] opcode;
    bit [63:0] mask;
    bit [511:0] data;
    bit [511:0] compare;
    bit poison;
  } writeback_t;

  typedef struct {
    int bidx;
    bit [1:0] resp;
    int cycle;
    bit atomic;
    int rt_index;
  } bdone_t;

  typedef struct {
    int due;
    int index;
    bit [1:0] error;
    bit poison;
  } result_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic wt_free_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_free_index;
  logic wt_alloc_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  logic [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  logic [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  logic [$clog2(READ_TRACKERS)-1:0] wt_bdone_rt_index;
  logic [$clog2(READ_TRACKERS)-1:0] wt_alloc_rt_index;
  logic [ID_WIDTH-1:0] wt_alloc_id;
  logic [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  logic s_atomic_done_valid;
  logic s_atomic_done_ready;
  logic [WT_INDEX_WIDTH-1:0] s_atomic_done_index;
  logic [IOCB_AXI_RESP_WIDTH-1:0] s_atomic_done_resp;
  logic [IOCB_OPCODE_WIDTH-1:0] m_wb_atomic;
  logic [$clog2(READ_TRACKERS)-1:0] m_wb_rt_index;
  logic [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  logic wt_alloc_nosnoop;
  logic wt_alloc_poison;
  logic [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  logic obuf_write_valid;
  logic [WT_INDEX_WIDTH-1:0] obuf_write_index;
  logic [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  logic [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  logic line_done_valid;
  logic [WT_INDEX_WIDTH-1:0] line_done_index;
  logic [IOCB_LINE_BYTES-1:0] line_done_mask;
  logic [N-1:0] wt_may_request;
  logic [N-1:0] wt_reads_in = '1;
  logic [N-1:0] wt_may_commit;
  logic [N-1:0] wt_chain_valid;
  logic [N*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  logic wt_probe_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_probe_index;
  logic [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  logic wt_probe_aged;
  logic wt_probe_free;
  logic rt_probe_valid;
  logic [WT_INDEX_WIDTH-1:0] rt_probe_index;
  logic rt_probe_blocked;
  logic dev_go_valid;
  logic dev_go_write;
  logic [DEV_INDEX_WIDTH-1:0] dev_go_index;
  logic snp_release_valid;
  logic [WT_INDEX_WIDTH-1:0] snp_release_index;
  logic snp_hold_valid;
  logic [WT_INDEX_WIDTH-1:0] snp_hold_index;
  logic [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  logic timeout_tick;
  logic [N*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  logic [N-1:0] wt_busy;
  logic [N-1:0] wt_holdable;
  logic [N-1:0] wt_releasable;
  logic wt_commit_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_commit_index;
  logic [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  logic wt_retire_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_retire_index;
  logic wt_bdone_valid;
  logic [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  logic [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  logic m_wreq_valid;
  logic m_wreq_ready;
  logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  logic [WT_INDEX_WIDTH-1:0] m_wreq_index;
  logic [IOCB_HOME_WIDTH-1:0] m_wreq_home;
  logic [LINE_ADDR_WIDTH-1:0] m_wreq_line;
  logic [IOCB_ATTR_WIDTH-1:0] m_wreq_attr;
  logic m_wreq_allow_retry;
  logic m_wb_valid;
  logic m_wb_ready;
  logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_wb_opcode;
  logic [WT_INDEX_WIDTH-1:0] m_wb_index;
  logic [IOCB_HOME_WIDTH-1:0] m_wb_home;
  logic [LINE_ADDR_WIDTH-1:0] m_wb_line;
  logic [IOCB_LINE_BYTES-1:0] m_wb_mask;
  logic [IOCB_LINE_WIDTH-1:0] m_wb_data;
  logic m_wb_poison;
  logic m_wb_comp;
  logic m_wb_reserved;
  logic [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;
  logic m_ack_valid;
  logic m_ack_ready;
  logic [WT_INDEX_WIDTH-1:0] m_ack_index;
  logic [IOCB_HOME_WIDTH-1:0] m_ack_home;
  logic s_wrsp_valid;
  logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_wrsp_opcode;
  logic [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  logic [IOCB_FAB_ERROR_WIDTH-1:0] s_wrsp_error;
  logic s_wregrant_valid;
  logic [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  logic s_wdat_valid;
  logic [WT_INDEX_WIDTH-1:0] s_wdat_index;
  logic [IOCB_LINE_WIDTH-1:0] s_wdat_data;
  logic s_wdat_poison;
  logic [IOCB_FAB_ERROR_WIDTH-1:0] s_wdat_error;
  logic err_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  logic [LINE_ADDR_WIDTH-1:0] err_line;
  logic [ID_WIDTH-1:0] err_id;
  logic [IOCB_TAG_WIDTH-1:0] err_tag;
  logic [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] err_counts;

  iocb_write_tracker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .READ_TRACKERS(READ_TRACKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wt_free_valid(wt_free_valid),
      .wt_free_index(wt_free_index),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_line(wt_alloc_line),
      .wt_alloc_opcode(wt_alloc_opcode),
      .wt_alloc_rtype(wt_alloc_rtype),
      .wt_alloc_nosnoop(wt_alloc_nosnoop),
      .wt_alloc_poison(wt_alloc_poison),
      .wt_alloc_bidx(wt_alloc_bidx),
      .wt_alloc_rt_index(wt_alloc_rt_index),
      .wt_alloc_id(wt_alloc_id),
      .wt_alloc_tag(wt_alloc_tag),
      .obuf_write_valid(obuf_write_valid),
      .obuf_write_index(obuf_write_index),
      .obuf_write_data(obuf_write_data),
      .obuf_write_mask(obuf_write_mask),
      .line_done_valid(line_done_valid),
      .line_done_index(line_done_index),
      .line_done_mask(line_done_mask),
      .wt_may_request(wt_may_request),
      .wt_reads_in(wt_reads_in),
      .wt_may_commit(wt_may_commit),
      .wt_chain_valid(wt_chain_valid),
      .wt_chain_index_flat(wt_chain_index_flat),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked),
      .dev_go_valid(dev_go_valid),
      .dev_go_write(dev_go_write),
      .dev_go_index(dev_go_index),
      .snp_release_valid(snp_release_valid),
      .snp_release_index(snp_release_index),
      .snp_hold_valid(snp_hold_valid),
      .snp_hold_index(snp_hold_index),
      .cfg_home_table(cfg_home_table),
      .timeout_tick(timeout_tick),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_holdable(wt_holdable),
      .wt_releasable(wt_releasable),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_index(wt_commit_index),
      .wt_commit_line(wt_commit_line),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .wt_bdone_valid(wt_bdone_valid),
      .wt_bdone_bidx(wt_bdone_bidx),
      .wt_bdone_resp(wt_bdone_resp),
      .wt_bdone_rt_index(wt_bdone_rt_index),
      .s_atomic_done_valid(s_atomic_done_valid),
      .s_atomic_done_ready(s_atomic_done_ready),
      .s_atomic_done_index(s_atomic_done_index),
      .s_atomic_done_resp(s_atomic_done_resp),
      .m_wreq_valid(m_wreq_valid),
      .m_wreq_ready(m_wreq_ready),
      .m_wreq_opcode(m_wreq_opcode),
      .m_wreq_index(m_wreq_index),
      .m_wreq_home(m_wreq_home),
      .m_wreq_line(m_wreq_line),
      .m_wreq_attr(m_wreq_attr),
      .m_wreq_allow_retry(m_wreq_allow_retry),
      .m_wb_valid(m_wb_valid),
      .m_wb_ready(m_wb_ready),
      .m_wb_opcode(m_wb_opcode),
      .m_wb_index(m_wb_index),
      .m_wb_home(m_wb_home),
      .m_wb_line(m_wb_line),
      .m_wb_mask(m_wb_mask),
      .m_wb_data(m_wb_data),
      .m_wb_poison(m_wb_poison),
      .m_wb_comp(m_wb_comp),
      .m_wb_reserved(m_wb_reserved),
      .m_wb_atomic(m_wb_atomic),
      .m_wb_rt_index(m_wb_rt_index),
      .m_wb_credits(m_wb_credits),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_index(m_ack_index),
      .m_ack_home(m_ack_home),
      .s_wrsp_valid(s_wrsp_valid),
      .s_wrsp_opcode(s_wrsp_opcode),
      .s_wrsp_index(s_wrsp_index),
      .s_wrsp_error(s_wrsp_error),
      .s_wregrant_valid(s_wregrant_valid),
      .s_wregrant_index(s_wregrant_index),
      .s_wdat_valid(s_wdat_valid),
      .s_wdat_index(s_wdat_index),
      .s_wdat_data(s_wdat_data),
      .s_wdat_poison(s_wdat_poison),
      .s_wdat_error(s_wdat_error),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_line(err_line),
      .err_id(err_id),
      .err_tag(err_tag),
      .err_counts(err_counts)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // KNOBS
  string test;
  int seed;
  int lines_total;
  int streams;
  int relaxed_pct;
  int same_line_pct;
  int partial_pct;
  int empty_pct;
  int device_pct;
  int noncoherent_pct;
  int nosnoop_pct;
  int poison_pct;
  int retry_pct;
  int grant_error_pct;
  int data_poison_pct;
  int completion_error_pct;
  int snoop_pct;
  int alloc_pct;
  int fill_pct;
  int wreq_ready_pct;
  int ack_ready_pct;
  int latency_min;
  int latency_max;
  int slow_pct;  // answers delayed past three tick periods
  int tick_period;
  int credit_delay_max;
  int reverse_batch;  // home collects this many requests and answers in reverse
  bit credits_frozen;
  int atomic_pct;
  int atomic_error_pct;
  int atomic_poison_pct;  // ATOMIC_RESULT with poison, which leaves B OKAY
  int atomic_latency_min;
  int atomic_latency_max;

  // SCOREBOARD STATE
  int cycle;
  int errors;
  int checks;
  int serial;
  int lines_done;
  int last_progress;
  line_item_t pending_lines[$];
  message_t inbound[$];
  writeback_t expect_normal[$];
  writeback_t expect_reserved[$];
  bdone_t expect_bdone[$];
  int fill_queue[$];
  int device_queue[$];
  int reverse_pending[$];
  int hold_order[$];
  int credit_returns[$];
  int credits;
  int holds_outstanding;
  int expected_errors[string];
  typedef struct {
    string key;
    int cycle;
  } report_t;
  report_t early_reports[$];
  int expected_counts[IOCB_ERR_TYPES];
  int seen_counts[IOCB_ERR_TYPES];
  bit [LINE_ADDR_WIDTH-1:0] deferred_lines[$];
  int name_index[int];
  bit defer_names[int];
  int deferred[int];
  bit retry_names[int];
  int snoop_target;
  result_t atomic_results[$];
  int rt_serial;
  int atomics_sent;
  int atomics_done;
  int atomic_waits;  // results held back by a completion in the same cycle

  // per tracker
  bit live[N];
  int stream_of[N];
  bit relaxed_of[N];
  int age_of[N];
  longint line_of[N];
  int id_of[N];
  int tag_of[N];
  bit [1:0] rtype_of[N];
  bit nosnoop_of[N];
  bit aw_poison_of[N];
  int bidx_of[N];
  int name_of[N];
  bit [511:0] wdata_of[N];
  bit [63:0] wmask_of[N];
  int pieces_left[N];
  phase_t phase[N];
  bit [511:0] gdata_of[N];
  bit gbad_of[N];
  bit own_data_of[N];
  bit [1:0] resp_of[N];
  bit held_of[N];
  int hold_cycle[N];
  int acks_owed[N];
  bit [3:0] ack_home_of[N];
  int last_request;
  bit acked[N];
  bit busy_model[N];
  int retire_cycle[N];
  bit waiting[N];
  int wait_ticks[N];
  // The entries take answers and the tick one cycle after the port.
  bit waiting_before[N];
  bit tick_before;
  bit completion_before;
  bit commit_gate[N];
  bit request_gate[N];
  int commit_cycle[N];
  bit [3:0] atomic_of[N];
  int rt_index_of[N];
  int sent_cycle[N];
  int request_cycle[N];

  // stimulus
  int commits_seen;
  int device_retires;
  int device_retire_cycle;
  int device_turn_gap;  // fewest cycles from a device retire to the next device write-back
  int held_commits;
  int releases;
  int decision_cycle_commits;
  int first_commit;
  int last_commit;
  int rate_first;
  int rate_last;
  int rate_commits;
  bit rate_window;

  // Loop bounds are variables so that Verilator keeps the scoreboard loops
  // rolled. Unrolled, the 512-bit helpers make a C++ file of tens of MB.
  int line_bytes;
  int line_words;
  int trackers;

  // CHECK HELPERS
  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL write_tracker %s: too many errors", test);
      $finish;
    end
  endtask

  function automatic bit pct(int value);
    return ($urandom % 100) < value;
  endfunction

  function automatic int range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit [511:0] random_line();
    bit [511:0] value;
    for (int word = 0; word < line_words; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [511:0] bits_of(bit [63:0] mask);
    bit [511:0] value;
    for (int b = 0; b < line_bytes; b++) value[b*8+:8] = {8{mask[b]}};
    return value;
  endfunction

  function automatic bit [3:0] home_of(longint line);
    bit [3:0] fold = 0;
    for (int slice = 0; slice < (LINE_ADDR_WIDTH + 3) / 4; slice++) fold ^= 4'(line >> (4 * slice));
    return cfg_home_table[fold*4+:4];
  endfunction

  function automatic bit [1:0] map_error(bit [1:0] code);
    case (code)
      IOCB_FAB_OK: return IOCB_RESP_OKAY;
      IOCB_FAB_NONEXISTENT: return IOCB_RESP_DECERR;
      default: return IOCB_RESP_SLVERR;
    endcase
  endfunction

  function automatic bit [1:0] worse(bit [1:0] first, bit [1:0] second);
    if (first == IOCB_RESP_DECERR || second == IOCB_RESP_DECERR) return IOCB_RESP_DECERR;
    if (first == IOCB_RESP_SLVERR || second == IOCB_RESP_SLVERR) return IOCB_RESP_SLVERR;
    return IOCB_RESP_OKAY;
  endfunction

  // A report carries the line, ID and tag of its tracker, and zero for a
  // protocol error.
  function automatic string report_key(int kind, longint line, int id, int tag);
    return $sformatf("type %0d line %h ID %h tag %h", kind, line, id, tag);
  endfunction

  // A report may come a little ahead of the model, which sees a device
  // write only when it reaches the port.
  function automatic void expect_error(int kind, int index);
    string key = kind == IOCB_ERR_PROTOCOL ? report_key(kind, 0, 0, 0) :
        report_key(kind, line_of[index], id_of[index], tag_of[index]);
    expected_counts[kind]++;
    foreach (early_reports[position])
      if (early_reports[position].key == key) begin
        early_reports.delete(position);
        return;
      end
    expected_errors[key]++;
  endfunction

  // ORDERING TABLE STAND-IN
  function automatic bit older_same_line(int index);
    for (int other = 0; other < trackers; other++)
      if (live[other] && other != index && age_of[other] < age_of[index] &&
          line_of[other] == line_of[index])
        return 1;
    return 0;
  endfunction

  function automatic bit older_same_stream(int index);
    for (int other = 0; other < trackers; other++)
      if (live[other] && other != index && age_of[other] < age_of[index] &&
          stream_of[other] == stream_of[index])
        return 1;
    return 0;
  endfunction

  function automatic bit legal_commit(int index);
    return !older_same_line(index) && (relaxed_of[index] || !older_same_stream(index));
  endfunction

  task automatic drive_order();
    for (int index = 0; index < trackers; index++) begin
      int successor = -1;
      wt_may_request[index] = live[index] && !older_same_line(index) && !request_gate[index];
      wt_may_commit[index] = live[index] && legal_commit(index) && !commit_gate[index];
      wt_chain_valid[index] = 1'b0;
      wt_chain_index_flat[index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] = '0;
      if (live[index] && !older_same_stream(index)) begin
        for (int other = 0; other < trackers; other++)
          if (live[other] && other != index && stream_of[other] == stream_of[index] &&
              age_of[other] > age_of[index] &&
              (successor < 0 || age_of[other] < age_of[successor]))
            successor = other;
        if (successor >= 0 && !relaxed_of[successor]) begin
          wt_chain_valid[index] = 1'b1;
          wt_chain_index_flat[index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] = WT_INDEX_WIDTH'(successor);
        end
      end
    end
  endtask

  // HOME STAND-IN
  task automatic schedule(message_t message);
    inbound.push_back(message);
  endtask

  task automatic inject(int kind, bit [3:0] opcode, int index, bit [1:0] error, bit poison);
    message_t message;
    message.due = cycle;
    message.kind = kind;
    message.opcode = opcode;
    message.index = index;
    message.error = error;
    message.poison = poison;
    message.data = random_line();
    message.bogus = 1'b1;
    schedule(message);
  endtask

  task automatic answer_request(int index, longint due);
    message_t message;
    message.due = due;
    message.index = index;
    message.error = IOCB_FAB_OK;
    message.poison = 1'b0;
    message.data = random_line();
    message.bogus = 1'b0;
    if (pct(grant_error_pct)) message.error = 2'(range(1, 3));
    if (own_data_of[index]) begin
      message.kind = 1;
      message.opcode = IOCB_DAT_GRANT_DATA;
      message.poison = pct(data_poison_pct);
    end else begin
      message.kind = 0;
      message.opcode = IOCB_RSP_GRANT;
    end
    schedule(message);
  endtask

  task automatic home_takes_request(int index, bit allow_retry);
    int due;
    message_t message;
    due = cycle + range(latency_min, latency_max);
    if (pct(slow_pct) && tick_period > 0) due = cycle + 3 * tick_period + range(1, tick_period);
    if (allow_retry && (pct(retry_pct) || retry_names.exists(name_of[index]))) begin
      if (retry_names.exists(name_of[index])) retry_names.delete(name_of[index]);
      message.due = due;
      message.kind = 0;
      message.opcode = IOCB_RSP_RETRY;
      message.index = index;
      message.error = 2'(range(0, 3));  // ignored on RETRY
      message.poison = 1'b0;
      message.data = '0;
      message.bogus = 1'b0;
      schedule(message);
    end else if (defer_names.exists(name_of[index])) begin
      deferred[name_of[index]] = index;
      return;
    end else if (reverse_batch > 0) begin
      reverse_pending.push_back(index);
      if (reverse_pending.size() == reverse_batch) begin
        for (int position = 0; position < reverse_batch; position++)
          answer_request(reverse_pending[reverse_batch-1-position], due + position);
        reverse_pending.delete();
      end
    end else begin
      answer_request(index, due);
    end
  endtask

  // One message per inbound channel and cycle, earliest due first.
  bit rsp_bogus;
  bit dat_bogus;

  task automatic drive_inbound();
    int pick[3] = '{-1, -1, -1};
    s_wrsp_valid = 1'b0;
    s_wdat_valid = 1'b0;
    s_wregrant_valid = 1'b0;
    for (int position = 0; position < inbound.size(); position++) begin
      int kind = inbound[position].kind;
      if (inbound[position].due <= cycle &&
          (pick[kind] < 0 || inbound[position].due < inbound[pick[kind]].due))
        pick[kind] = position;
    end
    if (pick[0] >= 0) begin
      message_t message = inbound[pick[0]];
      s_wrsp_valid = 1'b1;
      s_wrsp_opcode = message.opcode;
      s_wrsp_index = WT_INDEX_WIDTH'(message.index);
      s_wrsp_error = message.error;
      rsp_bogus = message.bogus;
    end
    if (pick[1] >= 0) begin
      message_t message = inbound[pick[1]];
      s_wdat_valid = 1'b1;
      s_wdat_index = WT_INDEX_WIDTH'(message.index);
      s_wdat_data = message.data;
      s_wdat_poison = message.poison;
      s_wdat_error = message.error;
      dat_bogus = message.bogus;
    end
    // ATOMIC_RESULT reaches the write tracker from the read tracker, which
    // keeps it until it is taken.
    s_atomic_done_valid = 1'b0;
    if (atomic_results.size() > 0 && atomic_results[0].due <= cycle) begin
      s_atomic_done_valid = 1'b1;
      s_atomic_done_index = WT_INDEX_WIDTH'(atomic_results[0].index);
      s_atomic_done_resp = map_error(atomic_results[0].error);
    end
    if (pick[2] >= 0) begin
      s_wregrant_valid = 1'b1;
      s_wregrant_index = WT_INDEX_WIDTH'(inbound[pick[2]].index);
    end
    begin
      int order[$];
      for (int kind = 0; kind < 3; kind++) if (pick[kind] >= 0) order.push_back(pick[kind]);
      order.rsort();
      foreach (order[position]) inbound.delete(order[position]);
    end
  endtask

  // FRONT END STAND-IN
  task automatic drive_front();
    line_item_t item;
    wt_alloc_valid = 1'b0;
    obuf_write_valid = 1'b0;
    line_done_valid = 1'b0;

    // allocation
    if (wt_free_valid && pending_lines.size() > 0 && pct(alloc_pct)) begin
      item = pending_lines[0];
      wt_alloc_valid = 1'b1;
      wt_alloc_index = wt_free_index;
      wt_alloc_line = LINE_ADDR_WIDTH'(item.line);
      wt_alloc_opcode = item.atomic != 0 ? item.atomic : IOCB_AXOP_NORMAL;
      wt_alloc_rt_index = $clog2(READ_TRACKERS)'(rt_serial);
      wt_alloc_rtype = item.rtype;
      wt_alloc_nosnoop = item.nosnoop;
      wt_alloc_poison = item.poison;
      wt_alloc_bidx = B_INDEX_WIDTH'(item.name % B_BURSTS);
      wt_alloc_id = ID_WIDTH'(item.name * 37 + item.stream);
      wt_alloc_tag = IOCB_TAG_WIDTH'(item.name * 40503);
    end

    // W data, one ownership buffer write per cycle
    if (fill_queue.size() > 0 && pct(fill_pct)) begin
      int index = fill_queue[0];
      bit [63:0] piece;
      bit [511:0] data;
      if (pieces_left[index] > 1) piece = wmask_of[index] & 64'({$urandom, $urandom});
      else piece = wmask_of[index];
      data = random_line();
      data = (data & ~bits_of(piece)) | (wdata_of[index] & bits_of(piece));
      obuf_write_valid = 1'b1;
      obuf_write_index = WT_INDEX_WIDTH'(index);
      obuf_write_data = data;
      obuf_write_mask = bits_of(piece);
      if (pieces_left[index] == 1) begin
        line_done_valid = 1'b1;
        line_done_index = WT_INDEX_WIDTH'(index);
        line_done_mask = wmask_of[index];
      end
    end
  endtask

  // SNOOP ENGINE STAND-IN
  task automatic drive_snoop();
    int candidates[$];
    snp_hold_valid = 1'b0;
    snp_release_valid = 1'b0;
    if (holds_outstanding >= SNOOP_DEPTH) return;
    if (snoop_target >= 0) begin
      if (phase[snoop_target] == PH_GRANTED && acked[snoop_target] && !held_of[snoop_target]) begin
        candidates.push_back(snoop_target);
        snoop_target = -1;
      end
    end else if (pct(snoop_pct)) begin
      for (int index = 0; index < trackers; index++)
        if (phase[index] == PH_GRANTED && acked[index] && !held_of[index])
          candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    begin
      int index = candidates[$urandom%candidates.size()];
      checks++;
      if (wt_holdable[index] == wt_releasable[index])
        fail($sformatf("granted tracker %0d holdable %0b releasable %0b", index,
                       wt_holdable[index], wt_releasable[index]));
      if (wt_may_commit[index] && !wt_holdable[index])
        fail($sformatf("tracker %0d may commit but is not holdable (granted %b)", index,
                       dut.granted[index]));
      if (wt_commit_valid && wt_commit_index == index) begin
        if (!wt_holdable[index]) fail($sformatf("tracker %0d commits while releasable", index));
        decision_cycle_commits++;
      end else if (wt_holdable[index]) begin
        snp_hold_valid = 1'b1;
        snp_hold_index = WT_INDEX_WIDTH'(index);
      end else begin
        snp_release_valid = 1'b1;
        snp_release_index = WT_INDEX_WIDTH'(index);
      end
    end
  endtask

  // DEVICE ORDER STAND-IN
  task automatic drive_device();
    dev_go_valid = device_queue.size() > 0;
    dev_go_write = 1'b1;
    dev_go_index = device_queue.size() > 0 ? DEV_INDEX_WIDTH'(device_queue[0]) : '0;
  endtask

  // DATA CREDITS
  // Ready follows the fabric port: a held write-back may use any credit,
  // every other one only credits above the reserve.
  assign m_wb_ready = rst_n && (m_wb_reserved ? credits > 0 : credits > SNOOP_DEPTH);
  assign m_wb_credits = (credits > SNOOP_DEPTH) ? IOCB_CREDIT_WIDTH'(credits - SNOOP_DEPTH) : '0;

  // DRIVE
  task automatic drive();
    drive_order();
    drive_inbound();
    drive_front();
    drive_device();
    m_wreq_ready = pct(wreq_ready_pct);
    m_ack_ready = pct(ack_ready_pct);
    timeout_tick = tick_period > 0 && cycle % tick_period == tick_period - 1;
  endtask

  // MONITOR
  bit wb_stalled;
  writeback_t stalled_wb;
  bit [N-1:0] busy_before;

  task automatic monitor();
    // busy
    for (int index = 0; index < trackers; index++)
      if (wt_busy[index] !== busy_model[index])
        fail($sformatf("wt_busy[%0d] %b, expected %b", index, wt_busy[index], busy_model[index]));

    // free list
    if (wt_free_valid) begin
      int index = wt_free_index;
      if (live[index] || phase[index] != PH_IDLE)
        fail($sformatf("free tracker %0d still in use", index));
      if (retire_cycle[index] >= 0 && cycle < retire_cycle[index] + 2)
        fail($sformatf("tracker %0d offered %0d cycles after retire", index,
                       cycle - retire_cycle[index]));
    end

    // holdable and releasable
    for (int index = 0; index < trackers; index++) begin
      if (wt_holdable[index] && wt_releasable[index])
        fail($sformatf("tracker %0d holdable and releasable", index));
      if ((wt_holdable[index] || wt_releasable[index]) && phase[index] != PH_GRANTED)
        fail($sformatf("tracker %0d holdable or releasable while not granted", index));
    end

    // allocation
    if (wt_alloc_valid) begin
      int index = wt_alloc_index;
      line_item_t item = pending_lines.pop_front();
      if (live[index]) fail($sformatf("allocation of live tracker %0d", index));
      live[index] = 1;
      stream_of[index] = item.stream;
      relaxed_of[index] = item.relaxed;
      age_of[index] = serial++;
      line_of[index] = item.line;
      id_of[index] = int'(wt_alloc_id);
      tag_of[index] = int'(wt_alloc_tag);
      rtype_of[index] = item.rtype;
      nosnoop_of[index] = item.nosnoop;
      aw_poison_of[index] = item.poison;
      bidx_of[index] = item.name % B_BURSTS;
      name_of[index] = item.name;
      name_index[item.name] = index;
      wdata_of[index] = random_line();
      atomic_of[index] = item.atomic;
      rt_index_of[index] = rt_serial;
      rt_serial = (rt_serial + 1) % READ_TRACKERS;
      sent_cycle[index] = -1;
      request_cycle[index] = -1;
      if (item.atomic != 0) item.mask_kind = 3;
      case (item.mask_kind)
        0: wmask_of[index] = '1;
        1: begin
          wmask_of[index] = 64'({$urandom, $urandom}) & 64'({$urandom, $urandom});
          if (wmask_of[index] == '1) wmask_of[index][0] = 1'b0;
        end
        2: wmask_of[index] = '0;
        default: wmask_of[index] = item.operand_mask;
      endcase
      own_data_of[index] = wmask_of[index] != '1;
      pieces_left[index] = item.atomic != 0 ? 1 : range(1, 2);
      phase[index] = PH_FILL;
      gbad_of[index] = 0;
      resp_of[index] = IOCB_RESP_OKAY;
      held_of[index] = 0;
      acked[index] = 0;
      waiting[index] = 0;
      fill_queue.push_back(index);
      if (item.rtype == IOCB_RTYPE_DEVICE) device_queue.push_back(index);
      busy_model[index] = 1;
    end

    // W data
    if (obuf_write_valid) begin
      int index = fill_queue[0];
      pieces_left[index]--;
      if (pieces_left[index] == 0) begin
        void'(fill_queue.pop_front());
        phase[index] = rtype_of[index] == IOCB_RTYPE_DEVICE ? PH_DEV_WAIT :
            atomic_of[index] != 0 ? PH_ATOMIC_WAIT : PH_ASK;
      end
    end

    // requests
    if (m_wreq_valid && m_wreq_ready) begin
      int index = m_wreq_index;
      bit [2:0] attr;
      checks++;
      attr[IOCB_ATTR_NOSNOOP_BIT] = nosnoop_of[index];
      attr[IOCB_ATTR_NONCOHERENT_BIT] = rtype_of[index] == IOCB_RTYPE_NONCOHERENT;
      attr[IOCB_ATTR_DEVICE_BIT] = 1'b0;
      if (phase[index] != PH_ASK && phase[index] != PH_RESEND)
        fail($sformatf("request from tracker %0d in phase %s", index, phase[index].name()));
      if (m_wreq_allow_retry !== (phase[index] == PH_ASK))
        fail($sformatf("request %0d allow_retry %b in phase %s", index, m_wreq_allow_retry,
                       phase[index].name()));
      if (phase[index] == PH_ASK && older_same_line(index))
        fail($sformatf("request %0d ahead of an older write to line %h", index, line_of[index]));
      if (m_wreq_opcode !== (own_data_of[index] ? IOCB_REQ_OWN_DATA : IOCB_REQ_OWN_NODATA))
        fail($sformatf("request %0d opcode %0d for mask %h", index, m_wreq_opcode, wmask_of[index]));
      if (m_wreq_line !== LINE_ADDR_WIDTH'(line_of[index]) || m_wreq_home !== home_of(line_of[index])
          || m_wreq_attr !== attr)
        fail($sformatf("request %0d fields line %h home %0d attr %b", index, m_wreq_line,
                       m_wreq_home, m_wreq_attr));
      home_takes_request(index, m_wreq_allow_retry);
      last_request = cycle;
      request_cycle[index] = cycle;
      phase[index] = PH_SENT;
      waiting[index] = 1;
      wait_ticks[index] = 0;
    end

    // inbound messages
    if (s_wrsp_valid && rsp_bogus) expect_error(IOCB_ERR_PROTOCOL, s_wrsp_index);
    if (s_wdat_valid && dat_bogus) expect_error(IOCB_ERR_PROTOCOL, s_wdat_index);
    if (s_wrsp_valid && !rsp_bogus) begin
      int index = s_wrsp_index;
      case (s_wrsp_opcode)
        IOCB_RSP_GRANT: begin
          phase[index] = PH_GRANTED;
          gbad_of[index] = s_wrsp_error != IOCB_FAB_OK;
          resp_of[index] = map_error(s_wrsp_error);
          acks_owed[index]++;
          ack_home_of[index] = home_of(line_of[index]);
          waiting[index] = 0;
          if (s_wrsp_error != IOCB_FAB_OK) expect_error(IOCB_ERR_GRANT, index);
        end
        IOCB_RSP_RETRY: begin
          // The fabric port matches a credit grant only to a request already
          // on its retry list, so the regrant comes a cycle later at least.
          message_t message;
          phase[index] = PH_RETRIED;
          message.due = cycle + range(1, 12);
          message.kind = 2;
          message.opcode = IOCB_RSP_CREDIT_GRANT;
          message.index = index;
          message.error = IOCB_FAB_OK;
          message.poison = 1'b0;
          message.data = '0;
          message.bogus = 1'b0;
          schedule(message);
        end
        IOCB_RSP_COMPLETION: begin
          phase[index] = PH_DEV_DONE;
          resp_of[index] = map_error(s_wrsp_error);
          waiting[index] = 0;
          if (s_wrsp_error != IOCB_FAB_OK) expect_error(IOCB_ERR_COMPLETION, index);
        end
        default: ;
      endcase
    end
    if (s_wdat_valid && !dat_bogus) begin
      int index = s_wdat_index;
      phase[index] = PH_GRANTED;
      gdata_of[index] = s_wdat_data;
      gbad_of[index] = s_wdat_poison || s_wdat_error != IOCB_FAB_OK;
      resp_of[index] = worse(map_error(s_wdat_error),
                             s_wdat_poison ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY);
      acks_owed[index]++;
      ack_home_of[index] = home_of(line_of[index]);
      waiting[index] = 0;
      if (s_wdat_error != IOCB_FAB_OK) expect_error(IOCB_ERR_GRANT, index);
      if (s_wdat_poison) expect_error(IOCB_ERR_POISON_IN, index);
    end
    if (s_wregrant_valid) phase[s_wregrant_index] = PH_RESEND;

    // atomic results
    if (s_atomic_done_valid) begin
      int index = s_atomic_done_index;
      checks++;
      if (s_atomic_done_ready !== !completion_before)
        fail($sformatf("atomic result ready %b with a completion %b in the cycle before",
                       s_atomic_done_ready, completion_before));
      if (s_atomic_done_ready) begin
        result_t result = atomic_results.pop_front();
        if (phase[index] != PH_ATOMIC_SENT)
          fail($sformatf("atomic result for tracker %0d in phase %s", index, phase[index].name()));
        phase[index] = PH_ATOMIC_DONE;
        resp_of[index] = map_error(result.error);
        atomics_done++;
      end else begin
        atomic_waits++;
      end
    end

    // timeouts
    // The tick of the cycle before counts for every write that was still
    // waiting at the end of that cycle and is not launched again in this one.
    if (tick_before) begin
      for (int index = 0; index < trackers; index++) begin
        bit launched = (m_wreq_valid && m_wreq_ready && m_wreq_index == index) ||
            (m_wb_valid && m_wb_ready && m_wb_comp && m_wb_index == index);
        if (waiting_before[index] && !launched) begin
          wait_ticks[index]++;
          if (wait_ticks[index] == 3) expect_error(IOCB_ERR_WRITE_TIMEOUT, index);
        end
      end
    end

    // acknowledgements
    if (m_ack_valid && m_ack_ready) begin
      int index = m_ack_index;
      checks++;
      if (acks_owed[index] == 0) fail($sformatf("GRANT_ACK for tracker %0d without a grant", index));
      else acks_owed[index]--;
      if (m_ack_home !== ack_home_of[index])
        fail($sformatf("GRANT_ACK %0d to home %0d, expected %0d", index, m_ack_home,
                       ack_home_of[index]));
      acked[index] = 1;
    end

    // snoop decisions
    if (snp_hold_valid) begin
      int index = snp_hold_index;
      held_of[index] = 1;
      hold_cycle[index] = cycle;
      hold_order.push_back(index);
      holds_outstanding++;
    end
    if (snp_release_valid) begin
      int index = snp_release_index;
      if (wt_commit_valid && wt_commit_index == index)
        fail($sformatf("tracker %0d released and committed in one cycle", index));
      phase[index] = PH_ASK;
      gbad_of[index] = 0;
      resp_of[index] = IOCB_RESP_OKAY;
      acked[index] = 0;
      releases++;
    end

    // commits
    if (wt_commit_valid) begin
      int index = wt_commit_index;
      writeback_t wb;
      checks++;
      commits_seen++;
      if (first_commit < 0) first_commit = cycle;
      last_commit = cycle;
      if (rate_window) begin
        if (rate_first < 0) rate_first = cycle;
        rate_last = cycle;
        rate_commits++;
      end
      if (phase[index] != PH_GRANTED)
        fail($sformatf("commit of tracker %0d in phase %s", index, phase[index].name()));
      if (!legal_commit(index))
        fail($sformatf("commit of tracker %0d (name %0d) ahead of an older write", index,
                       name_of[index]));
      if (wt_commit_line !== LINE_ADDR_WIDTH'(line_of[index]))
        fail($sformatf("commit line %h for tracker %0d", wt_commit_line, index));
      if (!wt_retire_valid || wt_retire_index != index)
        fail($sformatf("commit of tracker %0d without its retire", index));
      wb.index = index;
      wb.reserved = held_of[index];
      wb.line = line_of[index];
      wb.home = home_of(line_of[index]);
      wb.opcode = wmask_of[index] == '1 ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL;
      wb.mask = wmask_of[index];
      wb.data = (wdata_of[index] & bits_of(wmask_of[index])) |
          (gdata_of[index] & ~bits_of(wmask_of[index]));
      wb.compare = own_data_of[index] ? '1 : bits_of(wmask_of[index]);
      wb.poison = aw_poison_of[index] | gbad_of[index];
      if (held_of[index]) begin
        held_commits++;
        if (cycle - hold_cycle[index] > HOLD_BOUND)
          fail($sformatf("held tracker %0d committed %0d cycles after the hold", index,
                         cycle - hold_cycle[index]));
        if (hold_order.size() == 0 || hold_order[0] != index)
          fail($sformatf("held tracker %0d committed out of hold order", index));
        else void'(hold_order.pop_front());
        expect_reserved.push_back(wb);
      end else begin
        expect_normal.push_back(wb);
      end
      if (aw_poison_of[index]) expect_error(IOCB_ERR_POISON_OUT, index);
      phase[index] = PH_COMMITTED;
      commit_cycle[index] = cycle;
    end

    // write-backs
    if (wb_stalled && !(m_wb_valid && m_wb_index == stalled_wb.index &&
                        m_wb_reserved == stalled_wb.reserved))
      fail("write-back changed while stalled");
    wb_stalled = m_wb_valid && !m_wb_ready;
    stalled_wb.index = m_wb_index;
    stalled_wb.reserved = m_wb_reserved;
    if (m_wb_valid && m_wb_ready) begin
      int index = m_wb_index;
      bit [511:0] expect_data;
      bit [511:0] compare;
      writeback_t wb;
      checks++;
      credits--;
      credit_returns.push_back(cycle + range(2, credit_delay_max));
      if (atomic_of[index] != 0 && phase[index] == PH_ATOMIC_WAIT) begin
        result_t result;
        wb.index = index;
        wb.line = line_of[index];
        wb.home = home_of(line_of[index]);
        wb.opcode = IOCB_DAT_ATOMIC;
        wb.mask = wmask_of[index];
        wb.data = wdata_of[index] & bits_of(wmask_of[index]);
        wb.compare = '1;
        wb.poison = aw_poison_of[index];
        if (m_wb_atomic !== atomic_of[index] || m_wb_reserved || m_wb_comp ||
            m_wb_rt_index !== $clog2(READ_TRACKERS)'(rt_index_of[index]))
          fail($sformatf("atomic %0d sent with opcode %0d reserved %b comp %b read tracker %0d", index,
                         m_wb_atomic, m_wb_reserved, m_wb_comp, m_wb_rt_index));
        if (!legal_commit(index) || older_same_line(index))
          fail($sformatf("atomic %0d sent ahead of an older write", index));
        foreach (expect_normal[position])
          if (expect_normal[position].line == line_of[index])
            fail($sformatf("atomic %0d sent ahead of the write-back of tracker %0d to its line", index,
                           expect_normal[position].index));
        foreach (expect_reserved[position])
          if (expect_reserved[position].line == line_of[index])
            fail($sformatf("atomic %0d sent ahead of the write-back of tracker %0d to its line", index,
                           expect_reserved[position].index));
        if (aw_poison_of[index]) expect_error(IOCB_ERR_POISON_OUT, index);
        phase[index] = PH_ATOMIC_SENT;
        sent_cycle[index] = cycle;
        atomics_sent++;
        result.due = cycle + range(atomic_latency_min, atomic_latency_max);
        if (pct(slow_pct) && tick_period > 0) result.due = cycle + 3 * tick_period + range(1, tick_period);
        result.index = index;
        result.error = pct(atomic_error_pct) ? 2'(range(1, 3)) : IOCB_FAB_OK;
        result.poison = pct(atomic_poison_pct);
        atomic_results.push_back(result);
        atomic_results.sort(entry) with (entry.due);
      end else if (m_wb_atomic != 0) begin
        fail($sformatf("write-back %0d carries atomic opcode %0d", index, m_wb_atomic));
      end else if (m_wb_comp) begin
        wb.index = index;
        wb.line = line_of[index];
        wb.home = home_of(line_of[index]);
        wb.opcode = wmask_of[index] == '1 ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL;
        wb.mask = wmask_of[index];
        wb.data = wdata_of[index];
        wb.compare = bits_of(wmask_of[index]);
        wb.poison = aw_poison_of[index];
      end else if (m_wb_reserved) begin
        if (expect_reserved.size() == 0) fail("reserved write-back without a held commit");
        else wb = expect_reserved.pop_front();
        holds_outstanding--;
      end else begin
        if (expect_normal.size() == 0) fail("write-back without a commit");
        else wb = expect_normal.pop_front();
      end
      expect_data = wb.data;
      compare = wb.compare;
      if (wb.index != index)
        fail($sformatf("write-back of tracker %0d, expected %0d", index, wb.index));
      if (m_wb_opcode !== wb.opcode) fail($sformatf("write-back %0d opcode %0d", index, m_wb_opcode));
      if (m_wb_line !== LINE_ADDR_WIDTH'(wb.line) || m_wb_home !== wb.home || m_wb_mask !== wb.mask)
        fail($sformatf("write-back %0d line %h home %0d mask %h, expected line %h", index, m_wb_line,
                       m_wb_home, m_wb_mask, wb.line));
      if (m_wb_poison !== wb.poison || m_wb_comp !== (m_wb_comp && rtype_of[index] == IOCB_RTYPE_DEVICE))
        fail($sformatf("write-back %0d comp %b poison %b, expected poison %b", index, m_wb_comp,
                       m_wb_poison, wb.poison));
      if (m_wb_comp) begin
        if (phase[index] != PH_DEV_WAIT || device_queue.size() == 0 || device_queue[0] != index)
          fail($sformatf("device write %0d sent in phase %s", index, phase[index].name()));
        if (!legal_commit(index)) fail($sformatf("device write %0d sent ahead of its order", index));
        if (aw_poison_of[index]) expect_error(IOCB_ERR_POISON_OUT, index);
        phase[index] = PH_DEV_SENT;
        if (device_retire_cycle >= 0 &&
            (device_turn_gap < 0 || cycle - device_retire_cycle < device_turn_gap))
          device_turn_gap = cycle - device_retire_cycle;
        waiting[index] = 1;
        wait_ticks[index] = 0;
        begin
          message_t message;
          message.due = cycle + range(latency_min, latency_max);
          if (pct(slow_pct) && tick_period > 0) message.due = cycle + 3 * tick_period + 1;
          message.kind = 0;
          message.opcode = IOCB_RSP_COMPLETION;
          message.index = index;
          message.error = pct(completion_error_pct) ? 2'(range(1, 3)) : IOCB_FAB_OK;
          message.poison = 1'b0;
          message.data = '0;
          message.bogus = 1'b0;
          schedule(message);
        end
      end
      if (((m_wb_data ^ expect_data) & compare) != '0)
        fail($sformatf("write-back %0d data differs in bytes %h", index,
                       (m_wb_data ^ expect_data) & compare));
    end

    // retire
    if (wt_retire_valid) begin
      int index = wt_retire_index;
      checks++;
      if (phase[index] != PH_COMMITTED && phase[index] != PH_DEV_DONE && phase[index] != PH_ATOMIC_DONE)
        fail($sformatf("retire of tracker %0d in phase %s", index, phase[index].name()));
      if (phase[index] == PH_DEV_DONE) begin
        if (device_queue.size() == 0 || device_queue[0] != index)
          fail($sformatf("device retire %0d out of order", index));
        else void'(device_queue.pop_front());
        device_retires++;
        device_retire_cycle = cycle;
      end
      expect_bdone.push_back('{bidx: bidx_of[index], resp: resp_of[index], cycle: cycle,
                               atomic: atomic_of[index] != 0, rt_index: rt_index_of[index]});
      live[index] = 0;
      busy_model[index] = 0;
      phase[index] = PH_IDLE;
      retire_cycle[index] = cycle;
      lines_done++;
      last_progress = cycle;
    end

    // bdone
    if (wt_bdone_valid) begin
      checks++;
      if (expect_bdone.size() == 0) fail("bdone without a retire");
      else begin
        bdone_t entry = expect_bdone.pop_front();
        if (wt_bdone_bidx !== B_INDEX_WIDTH'(entry.bidx) || wt_bdone_resp !== entry.resp)
          fail($sformatf("bdone burst %0d resp %0d, expected burst %0d resp %0d", wt_bdone_bidx,
                         wt_bdone_resp, entry.bidx, entry.resp));
        if (cycle > entry.cycle + 1) fail("bdone late");
        if (entry.atomic && wt_bdone_rt_index !== $clog2(READ_TRACKERS)'(entry.rt_index))
          fail($sformatf("bdone of an atomic names read tracker %0d, expected %0d", wt_bdone_rt_index,
                         entry.rt_index));
      end
    end

    // error reports
    // One report gives the line, ID and tag of a tracker of each cycle with
    // errors, in the cycle those errors are counted. Events of other trackers
    // are only counted.
    begin
      int counted = 0;
      for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
        counted += int'(err_counts[kind*WT_COUNT_WIDTH+:WT_COUNT_WIDTH]);
      if (err_valid !== (counted > 0))
        fail($sformatf("error report valid %b with %0d errors counted", err_valid, counted));
      else if (err_valid && err_counts[err_type*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] == '0)
        fail($sformatf("error report of type %0d with no error of that type counted", err_type));
    end
    if (err_valid) begin
      string key = report_key(int'(err_type), longint'(err_line), int'(err_id), int'(err_tag));
      checks++;
      if (!expected_errors.exists(key) || expected_errors[key] == 0)
        early_reports.push_back('{key: key, cycle: cycle});
      else expected_errors[key]--;
    end
    while (early_reports.size() > 0 && early_reports[0].cycle + 8 < cycle) begin
      fail($sformatf("unexpected error report, %s", early_reports[0].key));
      void'(early_reports.pop_front());
    end

    // error counts, every event even when another tracker is reported
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      seen_counts[kind] += int'(err_counts[kind*WT_COUNT_WIDTH+:WT_COUNT_WIDTH]);

    // A reverse batch that cannot fill up is answered after a quiet spell.
    if (reverse_pending.size() > 0 && cycle - last_request > 16) begin
      for (int position = reverse_pending.size() - 1; position >= 0; position--)
        answer_request(reverse_pending[position], cycle + reverse_pending.size() - position);
      reverse_pending.delete();
    end

    // credits
    while (!credits_frozen && credit_returns.size() > 0 && credit_returns[0] <= cycle) begin
      void'(credit_returns.pop_front());
      credits++;
    end
    credit_returns.sort();

    waiting_before = waiting;
    tick_before = timeout_tick;
    completion_before = s_wrsp_valid && !rsp_bogus && s_wrsp_opcode == IOCB_RSP_COMPLETION;
  endtask

  // LINE GENERATION
  function automatic line_item_t make_line(int stream, longint line, int mask_kind);
    line_item_t item;
    item.stream = stream;
    item.relaxed = 0;
    item.line = line;
    item.rtype = IOCB_RTYPE_COHERENT;
    item.nosnoop = 0;
    item.poison = 0;
    item.mask_kind = mask_kind;
    item.name = lines_total++;
    item.atomic = 0;
    item.operand_mask = '0;
    return item;
  endfunction

  // Operand bytes of a far atomic: S bytes at the address for add and swap,
  // 2S bytes for compare-and-swap, aligned to their own size.
  function automatic line_item_t with_atomic(line_item_t item, bit [3:0] opcode, int size_bytes, int offset);
    int span = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 2 * size_bytes : size_bytes;
    item.atomic = opcode;
    item.operand_mask = ((64'(1) << span) - 1) << (offset - offset % span);
    if (item.rtype == IOCB_RTYPE_DEVICE) item.rtype = IOCB_RTYPE_COHERENT;  // device atomics end in the front end
    return item;
  endfunction

  function automatic line_item_t make_atomic(int stream, longint line, bit [3:0] opcode, int size_bytes,
                                             int offset);
    return with_atomic(make_line(stream, line, 1), opcode, size_bytes, offset);
  endfunction

  function automatic line_item_t random_atomic(line_item_t item);
    bit [3:0] opcode = 4'(IOCB_AXOP_ATOMIC_ADD + range(0, 2));
    int size_bytes = (opcode == IOCB_AXOP_ATOMIC_CAS) ? (4 << range(0, 2)) : (4 << range(0, 1));
    return with_atomic(item, opcode, size_bytes, range(0, 63));
  endfunction

  task automatic add_random_lines(int count);
    for (int number = 0; number < count; number++) begin
      line_item_t item;
      longint line = pct(same_line_pct) ? LINE_POOL + range(0, 3) : LINE_POOL + 16 + range(0, 4000);
      item = make_line(range(0, streams - 1), line, pct(partial_pct) ? 1 : (pct(empty_pct) ? 2 : 0));
      item.relaxed = pct(relaxed_pct);
      item.nosnoop = pct(nosnoop_pct);
      item.poison = pct(poison_pct);
      if (pct(device_pct)) item.rtype = IOCB_RTYPE_DEVICE;
      else if (pct(noncoherent_pct)) item.rtype = IOCB_RTYPE_NONCOHERENT;
      if (pct(atomic_pct)) item = random_atomic(item);
      pending_lines.push_back(item);
    end
  endtask

  // RUN
  // One process drives at the falling edge and one checks at the rising
  // edge. Tests only move knobs and wait, so each task has one call site.
  bit running;

  // The snoop decision waits a moment, so that wt_holdable and wt_commit
  // reflect this cycle's ordering inputs as they would for the snoop engine.
  always @(negedge clk) begin
    if (running) begin
      drive();
      #1;
      drive_snoop();
    end
  end

  always @(posedge clk) begin
    if (running && rst_n) begin
      monitor();
      cycle++;
    end
  end

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic run_until_idle(int limit);
    int start = cycle;
    last_progress = cycle;
    while (pending_lines.size() > 0 || lines_done < lines_total || inbound.size() > 0 || atomic_results.size() > 0 ||
           expect_bdone.size() > 0 || expect_normal.size() > 0 || expect_reserved.size() > 0) begin
      step();
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("no retire for %0d cycles, %0d of %0d lines done", STALL_LIMIT, lines_done,
                       lines_total));
        for (int index = 0; index < trackers; index++)
          $display("  tracker %0d phase %s live %0b busy %0b acks owed %0d", index,
                   phase[index].name(), live[index], wt_busy[index], acks_owed[index]);
        $display("  free %0b/%0d pending lines %0d inbound %0d", wt_free_valid, wt_free_index,
                 pending_lines.size(), inbound.size());
        break;
      end
      if (cycle - start > limit) begin
        fail("run limit reached");
        break;
      end
    end
    repeat (20) step();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  function automatic int index_of_name(int name);
    return name_index.exists(name) ? name_index[name] : -1;
  endfunction

  task automatic release_deferred(int name);
    defer_names.delete(name);
    if (deferred.exists(name)) begin
      answer_request(deferred[name], cycle + 1);
      deferred.delete(name);
    end
  endtask

  task automatic wait_phase(int name, phase_t wanted, int limit);
    repeat (limit) begin
      if (index_of_name(name) >= 0 && phase[index_of_name(name)] == wanted) return;
      step();
    end
    fail($sformatf("line %0d did not reach phase %s", name, wanted.name()));
  endtask

  task automatic final_checks();
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      if (seen_counts[kind] != expected_counts[kind])
        fail($sformatf("error type %0d counted %0d times, expected %0d", kind, seen_counts[kind],
                       expected_counts[kind]));
    foreach (early_reports[position])
      fail($sformatf("unexpected error report, %s", early_reports[position].key));
    for (int index = 0; index < trackers; index++) begin
      if (acks_owed[index] != 0) fail($sformatf("tracker %0d owes %0d GRANT_ACK", index,
                                                acks_owed[index]));
      if (live[index]) fail($sformatf("tracker %0d still live at the end", index));
    end
    if (expect_normal.size() != 0 || expect_reserved.size() != 0) fail("write-backs missing");
    if (atomic_results.size() != 0) fail($sformatf("%0d atomic results not taken", atomic_results.size()));
  endtask

  // DEFAULTS
  task automatic set_defaults();
    streams = 2;
    relaxed_pct = 0;
    same_line_pct = 0;
    partial_pct = 30;
    empty_pct = 5;
    device_pct = 0;
    noncoherent_pct = 0;
    nosnoop_pct = 0;
    poison_pct = 0;
    retry_pct = 0;
    grant_error_pct = 0;
    data_poison_pct = 0;
    completion_error_pct = 0;
    snoop_pct = 0;
    alloc_pct = 100;
    fill_pct = 100;
    wreq_ready_pct = 100;
    ack_ready_pct = 100;
    latency_min = 4;
    latency_max = 4;
    slow_pct = 0;
    tick_period = 0;
    credit_delay_max = 6;
    reverse_batch = 0;
    credits_frozen = 0;
    snoop_target = -1;
    atomic_pct = 0;
    atomic_error_pct = 0;
    atomic_poison_pct = 0;
    atomic_latency_min = 4;
    atomic_latency_max = 20;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wt_alloc_valid = 1'b0;
    obuf_write_valid = 1'b0;
    line_done_valid = 1'b0;
    wt_may_request = '0;
    wt_may_commit = '0;
    wt_chain_valid = '0;
    wt_chain_index_flat = '0;
    dev_go_valid = 1'b0;
    dev_go_write = 1'b0;
    dev_go_index = '0;
    snp_release_valid = 1'b0;
    snp_hold_valid = 1'b0;
    timeout_tick = 1'b0;
    m_wreq_ready = 1'b0;
    m_ack_ready = 1'b0;
    s_wrsp_valid = 1'b0;
    s_wdat_valid = 1'b0;
    s_wregrant_valid = 1'b0;
    s_atomic_done_valid = 1'b0;
    wt_alloc_rt_index = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  `include "tb_write_tracker_tests.svh"

  initial begin
    line_bytes = IOCB_LINE_BYTES;
    line_words = IOCB_LINE_WIDTH / 32;
    trackers = N;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checks = 0;
    serial = 0;
    lines_total = 0;
    lines_done = 0;
    device_retires = 0;
    device_retire_cycle = -1;
    device_turn_gap = -1;
    credits = DATA_CREDITS;
    holds_outstanding = 0;
    running = 0;
    last_request = 0;
    first_commit = -1;
    rate_first = -1;
    rate_window = 0;
    rate_commits = 0;
    wb_stalled = 0;
    for (int index = 0; index < trackers; index++) begin
      live[index] = 0;
      phase[index] = PH_IDLE;
      busy_model[index] = 0;
      retire_cycle[index] = -1;
      acks_owed[index] = 0;
      commit_gate[index] = 0;
      request_gate[index] = 0;
      held_of[index] = 0;
      waiting[index] = 0;
      waiting_before[index] = 0;
    end
    tick_before = 0;
    completion_before = 0;
    for (int entry = 0; entry < IOCB_HOMES_MAX; entry++)
      cfg_home_table[entry*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] = IOCB_HOME_WIDTH'(entry % 3);
    set_defaults();
    reset_dut();
    running = 1;
    run_test();
    final_checks();
    if (errors == 0)
      $display("PASS write_tracker %s (%0d trackers), %0d lines, %0d checks in %0d cycles", test, N,
               lines_total, checks, cycle);
    else $display("FAIL write_tracker %s: %0d errors", test, errors);
    $finish;
  end

  // READ PROBE
  // The read trackers are not modelled. Every probe is answered three cycles
  // later. Outside the rate tests one in four answers is blocked, so that
  // writes are probed again.
  localparam int PROBE_DELAY = 3;
  logic [PROBE_DELAY-1:0] probe_valid_pipe;
  logic [WT_INDEX_WIDTH-1:0] probe_index_pipe[PROBE_DELAY];
  logic [PROBE_DELAY-1:0] probe_blocked_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_pipe <= '0;
    end else begin
      probe_valid_pipe <= {probe_valid_pipe[PROBE_DELAY-2:0], wt_probe_valid};
    end
    probe_index_pipe[0] <= wt_probe_index;
    probe_blocked_pipe <= {probe_blocked_pipe[PROBE_DELAY-2:0], !rate_window && ($urandom % 4) == 0};
    for (int stage = 1; stage < PROBE_DELAY; stage++) begin
      probe_index_pipe[stage] <= probe_index_pipe[stage-1];
    end
  end

  assign rt_probe_valid = probe_valid_pipe[PROBE_DELAY-1];
  assign rt_probe_index = probe_index_pipe[PROBE_DELAY-1];
  assign rt_probe_blocked = probe_blocked_pipe[PROBE_DELAY-1];

endmodule
