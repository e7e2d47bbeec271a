// Read trackers with the read data RAM, snapshot reads and replay.
module iocb_read_tracker #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter DATA_WIDTH = 512,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_mask,
    rt_alloc_wt_index,
    rt_alloc_may_issue,
    rt_alloc_order_point,
    rt_may_issue,
    rt_order_point,
    snp_mark,
    wt_commit_valid,
    wt_commit_line,
    atomic_sent_valid,
    atomic_sent_index,
    atomic_sent_line,
    atomic_bsent_valid,
    atomic_bsent_index,
    m_atomic_done_valid,
    m_atomic_done_ready,
    m_atomic_done_index,
    m_atomic_done_resp,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    cfg_home_table,
    timeout_tick,
    rt_line_flat,
    rt_watched,
    rt_ready,
    rt_resp_flat,
    rt_poison,
    rt_release_valid,
    rt_release_index,
    rdata_read_valid,
    rdata_read_index,
    rdata_read_beat,
    rdata_read_data,
    rt_device_done_valid,
    m_rreq_valid,
    m_rreq_ready,
    m_rreq_spare,
    m_rreq_opcode,
    m_rreq_index,
    m_rreq_home,
    m_rreq_line,
    m_rreq_attr,
    m_rreq_mask,
    m_rreq_allow_retry,
    s_rrsp_valid,
    s_rrsp_opcode,
    s_rrsp_index,
    s_rrsp_error,
    s_rregrant_valid,
    s_rregrant_index,
    s_rdat_valid,
    s_rdat_index,
    s_rdat_data,
    s_rdat_poison,
    s_rdat_error,
    err_valid,
    err_type,
    err_line,
    err_id,
    err_tag,
    rt_alloc_id,
    rt_alloc_tag,
    rt_link_valid,
    rt_link_line,
    rt_link_may_issue,
    wt_probe_valid,
    wt_probe_index,
    wt_probe_line,
    wt_probe_aged,
    wt_probe_free,
    ar_pending_valid,
    ar_pending_page,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam PAGE_WIDTH = (ADDR_WIDTH > IOCB_PAGE_OFFSET) ? ADDR_WIDTH - IOCB_PAGE_OFFSET : 1;
  localparam PENDING = 4;  // active AR, two queued, input
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  output wire rt_free_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire rt_alloc_nosnoop;
  input wire rt_alloc_relaxed;
  input wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  input wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;  // write tracker of an atomic
  input wire rt_alloc_may_issue;
  input wire rt_alloc_order_point;
  input wire [READ_TRACKERS-1:0] rt_may_issue;  // from the cycle after the entry is written
  input wire [READ_TRACKERS-1:0] rt_order_point;
  input wire [READ_TRACKERS-1:0] snp_mark;
  input wire wt_commit_valid;
  input wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;

  // ATOMICS
  input wire atomic_sent_valid;
  input wire [RT_INDEX_WIDTH-1:0] atomic_sent_index;
  input wire [LINE_ADDR_WIDTH-1:0] atomic_sent_line;
  input wire atomic_bsent_valid;
  input wire [RT_INDEX_WIDTH-1:0] atomic_bsent_index;
  output wire m_atomic_done_valid;
  input wire m_atomic_done_ready;
  output wire [WT_INDEX_WIDTH-1:0] m_atomic_done_index;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_atomic_done_resp;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  input wire timeout_tick;
  output wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  output wire [READ_TRACKERS-1:0] rt_watched;
  output wire [READ_TRACKERS-1:0] rt_ready;
  output wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  output wire [READ_TRACKERS-1:0] rt_poison;
  input wire rt_release_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  input wire rdata_read_valid;
  input wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  input wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  output wire [DATA_WIDTH-1:0] rdata_read_data;
  output wire rt_device_done_valid;
  output wire m_rreq_valid;
  input wire m_rreq_ready;
  input wire m_rreq_spare;  // a credit is left after a send in this cycle
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rreq_opcode;
  output wire [RT_INDEX_WIDTH-1:0] m_rreq_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_rreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_rreq_line;
  output wire [IOCB_ATTR_WIDTH-1:0] m_rreq_attr;
  output wire [IOCB_LINE_BYTES-1:0] m_rreq_mask;
  output wire m_rreq_allow_retry;
  input wire s_rrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_rrsp_opcode;
  input wire [RT_INDEX_WIDTH-1:0] s_rrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rrsp_error;
  input wire s_rregrant_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rregrant_index;
  input wire s_rdat_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rdat_index;
  input wire [IOCB_LINE_WIDTH-1:0] s_rdat_data;
  input wire s_rdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rdat_error;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;
  input wire [ID_WIDTH-1:0] rt_alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;

  // WRITE PROBE
  input wire rt_link_valid;
  input wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  input wire rt_link_may_issue;
  input wire wt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  input wire wt_probe_aged;
  input wire wt_probe_free;  // the write may commit as soon as it is granted
  input wire [PENDING-1:0] ar_pending_valid;  // ARs not yet at the ordering table
  input wire [PENDING*PAGE_WIDTH-1:0] ar_pending_page;
  output wire rt_probe_valid;
  output wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  output wire rt_probe_blocked;
  wire [READ_TRACKERS-1:0] hold_writes;
  wire [READ_TRACKERS-1:0] hold_waiting_writes;

  // REPORT FIELDS
  wire [READ_TRACKERS*ID_WIDTH-1:0] id_flat;
  wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;

  localparam FOLD_SLICES = (LINE_ADDR_WIDTH + IOCB_HOME_WIDTH - 1) / IOCB_HOME_WIDTH;
  localparam FOLD_WIDTH = FOLD_SLICES * IOCB_HOME_WIDTH;
  localparam PICK_GROUP = 16;
  localparam GROUP_ROWS = 16;
  localparam ALLOC_GROUPS = (READ_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;

  function [IOCB_HOME_WIDTH-1:0] line_fold;
    input [LINE_ADDR_WIDTH-1:0] line_address;
    reg [FOLD_WIDTH-1:0] padded;
    integer slice;
    begin
      padded = {FOLD_WIDTH{1'b0}};
      padded[LINE_ADDR_WIDTH-1:0] = line_address;
      line_fold = {IOCB_HOME_WIDTH{1'b0}};
      for (slice = 0; slice < FOLD_SLICES; slice = slice + 1) begin
        line_fold = line_fold ^ padded[slice*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH];
      end
    end
  endfunction

  // TRACKER VECTORS
  wire [READ_TRACKERS-1:0] request;
  wire [READ_TRACKERS*IOCB_FAB_OPCODE_WIDTH-1:0] request_opcode_flat;
  wire [READ_TRACKERS*IOCB_ATTR_WIDTH-1:0] request_attr_flat;
  wire [READ_TRACKERS-1:0] request_allow_retry;
  wire [READ_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  wire [READ_TRACKERS-1:0] zero_data;
  wire [READ_TRACKERS-1:0] data_accept;
  wire [READ_TRACKERS-1:0] answer_device;
  wire [READ_TRACKERS-1:0] finish;
  wire [READ_TRACKERS-1:0] err_read;
  wire [READ_TRACKERS-1:0] err_poison;
  wire [READ_TRACKERS-1:0] err_timeout;
  wire [READ_TRACKERS-1:0] report_read;
  wire [READ_TRACKERS-1:0] report_poison;
  wire [READ_TRACKERS-1:0] report_timeout;
  wire [READ_TRACKERS-1:0] pick_grant;
  wire [READ_TRACKERS-1:0] atomic_done;
  wire [READ_TRACKERS-1:0] atomic_done_taken;
  wire [READ_TRACKERS-1:0] atomic_mark;

  // ALLOCATION
  wire [IOCB_HOME_WIDTH-1:0] alloc_fold;
  wire [IOCB_HOME_WIDTH-1:0] alloc_home;
  wire alloc_order_point;
  wire alloc_device;
  wire alloc_read;
  wire alloc_maintenance;
  wire alloc_can_send;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] alloc_request_opcode;
  wire [IOCB_ATTR_WIDTH-1:0] alloc_attr;

  assign alloc_fold = line_fold(rt_alloc_line);
  assign alloc_home = cfg_home_table[alloc_fold*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH];
  assign alloc_order_point = rt_alloc_order_point | rt_alloc_relaxed;
  assign alloc_device = rt_alloc_rtype == IOCB_RTYPE_DEVICE;
  assign alloc_read = rt_alloc_opcode == IOCB_AXOP_NORMAL;
  assign alloc_maintenance = (rt_alloc_opcode == IOCB_AXOP_CLEAN) |
      (rt_alloc_opcode == IOCB_AXOP_INVALIDATE);

  // An idle read goes straight from rt_alloc to the request register and
  // leaves in the next cycle.
  assign alloc_can_send = rt_alloc_valid & rt_alloc_may_issue & ~alloc_device &
      (alloc_read | (alloc_maintenance & alloc_order_point));

  assign alloc_request_opcode = (rt_alloc_opcode == IOCB_AXOP_CLEAN) ? IOCB_REQ_CLEAN :
      (rt_alloc_opcode == IOCB_AXOP_INVALIDATE) ? IOCB_REQ_INVALIDATE :
      alloc_order_point ? IOCB_REQ_READ_ONCE : IOCB_REQ_READ_WATCHED;

  assign alloc_attr[IOCB_ATTR_NOSNOOP_BIT] = rt_alloc_nosnoop;
  assign alloc_attr[IOCB_ATTR_NONCOHERENT_BIT] = rt_alloc_rtype == IOCB_RTYPE_NONCOHERENT;
  assign alloc_attr[IOCB_ATTR_DEVICE_BIT] = 1'b0;

  // FREE LIST
  // A tracker that finishes in cycle t is in the free list from t + 1 and can
  // be the head from t + 2, which keeps it out of allocation compares in flight.
  wire free_head_valid;
  wire [RT_INDEX_WIDTH-1:0] free_head_index;

  iocb_free_list #(
      .ENTRIES(READ_TRACKERS),
      .PICK_GROUP(PICK_GROUP)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .take(rt_alloc_valid),
      .freed(finish),
      .head_valid(free_head_valid),
      .head_index(free_head_index)
  );

  // OWN COMMITS AND ATOMICS
  // The compare runs a cycle after wt_commit. A read sent up to the commit
  // cycle is then watched already, and one sent later is held by the home
  // until the write-back arrives. Watched reads of an atomic's line are
  // marked the same way when its ATOMIC message leaves. Both lines are
  // copied per group of entries with the allocation below.
  wire [ALLOC_GROUPS-1:0] commit_valid_reg;
  wire [ALLOC_GROUPS*LINE_ADDR_WIDTH-1:0] commit_line_reg;
  wire [ALLOC_GROUPS-1:0] atomic_sent_valid_reg;
  wire [ALLOC_GROUPS*LINE_ADDR_WIDTH-1:0] atomic_sent_line_reg;

  // REQUEST REGISTER CONTROL
  // A request is loaded only when a read-lane credit is sure to be in hand in
  // the next cycle, so it leaves in the cycle after its pick. A read that
  // waits for a credit stays unpicked, and its opcode and watch follow its
  // ordering point until it goes.
  reg rreq_valid_reg;
  reg [RT_INDEX_WIDTH-1:0] rreq_index_reg;
  wire rreq_free;
  wire rreq_sent;
  wire rreq_open;
  wire pick_valid;
  wire pick_load;
  wire bypass_open;
  wire bypass_load;
  wire device_turn;

  assign rreq_free   = ~rreq_valid_reg | m_rreq_ready;
  assign rreq_sent   = rreq_valid_reg & m_rreq_ready;
  assign rreq_open   = m_rreq_ready & (~rreq_valid_reg | m_rreq_spare);
  assign device_turn = dev_go_valid & ~dev_go_write;
  assign pick_load   = rreq_open & pick_valid;
  assign bypass_open = rreq_open & ~pick_valid;
  assign bypass_load = bypass_open & alloc_can_send;

  // GROUP COPIES
  // The entries take an allocation one cycle late from a copy per group of
  // 16, so no allocation field fans out from one register to every entry.
  // The bypass decision goes with it, and the own-commit and ATOMIC compares
  // of that cycle are made on the copied line. Every copy is a kept
  // iocb_copy_reg, because synthesis would merge plain flops with equal
  // inputs back into one register.
  localparam ALLOC_FIELD_WIDTH = RT_INDEX_WIDTH + LINE_ADDR_WIDTH + IOCB_HOME_WIDTH +
      IOCB_OPCODE_WIDTH + IOCB_RTYPE_WIDTH + 3 + ID_WIDTH + IOCB_TAG_WIDTH;

  wire [ALLOC_GROUPS-1:0] alloc_valid_reg;
  wire [ALLOC_GROUPS*RT_INDEX_WIDTH-1:0] alloc_index_reg;
  wire [ALLOC_GROUPS*LINE_ADDR_WIDTH-1:0] alloc_line_reg;
  wire [ALLOC_GROUPS*IOCB_HOME_WIDTH-1:0] alloc_home_reg;
  wire [ALLOC_GROUPS*IOCB_OPCODE_WIDTH-1:0] alloc_opcode_reg;
  wire [ALLOC_GROUPS*IOCB_RTYPE_WIDTH-1:0] alloc_rtype_reg;
  wire [ALLOC_GROUPS-1:0] alloc_nosnoop_reg;
  wire [ALLOC_GROUPS-1:0] alloc_sent_reg;
  wire [ALLOC_GROUPS-1:0] alloc_passed_reg;
  wire [ALLOC_GROUPS*ID_WIDTH-1:0] alloc_id_reg;
  wire [ALLOC_GROUPS*IOCB_TAG_WIDTH-1:0] alloc_tag_reg;

  genvar group;
  generate
    for (group = 0; group < ALLOC_GROUPS; group = group + 1) begin : g_group
      iocb_copy_reg #(
          .WIDTH(3),
          .RESET(1)
      ) u_flag_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({rt_alloc_valid, wt_commit_valid, atomic_sent_valid}),
          .q({alloc_valid_reg[group], commit_valid_reg[group], atomic_sent_valid_reg[group]})
      );

      iocb_copy_reg #(
          .WIDTH(ALLOC_FIELD_WIDTH),
          .RESET(0)
      ) u_alloc_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(rt_alloc_valid),
          .d({free_head_index, rt_alloc_line, alloc_home, rt_alloc_opcode, rt_alloc_rtype,
              rt_alloc_nosnoop, bypass_load, alloc_order_point, rt_alloc_id, rt_alloc_tag}),
          .q({alloc_index_reg[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH],
              alloc_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH],
              alloc_home_reg[group*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH],
              alloc_opcode_reg[group*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH],
              alloc_rtype_reg[group*IOCB_RTYPE_WIDTH+:IOCB_RTYPE_WIDTH],
              alloc_nosnoop_reg[group],
              alloc_sent_reg[group],
              alloc_passed_reg[group],
              alloc_id_reg[group*ID_WIDTH+:ID_WIDTH],
              alloc_tag_reg[group*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]})
      );

      iocb_copy_reg #(
          .WIDTH(2 * LINE_ADDR_WIDTH),
          .RESET(0)
      ) u_line_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({wt_commit_line, atomic_sent_line}),
          .q({commit_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH],
              atomic_sent_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]})
      );
    end
  endgenerate

  // TRACKERS
  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] TRACKER_INDEX = tracker;
      localparam GROUP = tracker / GROUP_ROWS;
      wire alloc_hit;
      wire [LINE_ADDR_WIDTH-1:0] alloc_line;
      wire alloc_mark;
      wire commit_valid;
      wire [LINE_ADDR_WIDTH-1:0] commit_line;
      wire atomic_valid;
      wire [LINE_ADDR_WIDTH-1:0] atomic_line;

      assign commit_valid = commit_valid_reg[GROUP];
      assign commit_line = commit_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH];
      assign atomic_valid = atomic_sent_valid_reg[GROUP];
      assign atomic_line = atomic_sent_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH];
      assign alloc_hit = alloc_valid_reg[GROUP] &
          (alloc_index_reg[GROUP*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] == TRACKER_INDEX);
      assign alloc_line = alloc_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH];
      assign alloc_mark = (commit_valid & (alloc_line == commit_line)) |
          (atomic_valid & (alloc_line == atomic_line));

      iocb_read_tracker_entry #(
          .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
          .ID_WIDTH(ID_WIDTH)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_valid(alloc_hit),
          .alloc_line(alloc_line),
          .alloc_home(alloc_home_reg[GROUP*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH]),
          .alloc_opcode(alloc_opcode_reg[GROUP*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH]),
          .alloc_rtype(alloc_rtype_reg[GROUP*IOCB_RTYPE_WIDTH+:IOCB_RTYPE_WIDTH]),
          .alloc_nosnoop(alloc_nosnoop_reg[GROUP]),
          .alloc_sent(alloc_sent_reg[GROUP]),
          .alloc_passed(alloc_passed_reg[GROUP]),
          .alloc_mark(alloc_mark),
          .may_issue(rt_may_issue[tracker]),
          .order_point(rt_order_point[tracker]),
          .device_go(device_turn & (dev_go_index[RT_INDEX_WIDTH-1:0] == TRACKER_INDEX)),
          .send_valid(pick_load & pick_grant[tracker]),
          .sent_valid(rreq_sent & (rreq_index_reg == TRACKER_INDEX)),
          .mark(snp_mark[tracker] | atomic_mark[tracker]),
          .commit_valid(commit_valid),
          .commit_line(commit_line),
          .rsp_valid(s_rrsp_valid & (s_rrsp_index == TRACKER_INDEX)),
          .rsp_opcode(s_rrsp_opcode),
          .rsp_error(s_rrsp_error),
          .dat_valid(s_rdat_valid & (s_rdat_index == TRACKER_INDEX)),
          .dat_poison(s_rdat_poison),
          .dat_error(s_rdat_error),
          .regrant_valid(s_rregrant_valid & (s_rregrant_index == TRACKER_INDEX)),
          .release_valid(rt_release_valid & (rt_release_index == TRACKER_INDEX)),
          .timeout_tick(timeout_tick),
          .atomic_sent(atomic_sent_valid & (atomic_sent_index == TRACKER_INDEX)),
          .atomic_bsent(atomic_bsent_valid & (atomic_bsent_index == TRACKER_INDEX)),
          .atomic_done_taken(atomic_done_taken[tracker]),
          .report_read(report_read[tracker]),
          .report_poison(report_poison[tracker]),
          .report_timeout(report_timeout[tracker]),
          .request(request[tracker]),
          .request_opcode(request_opcode_flat[tracker*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH]),
          .request_attr(request_attr_flat[tracker*IOCB_ATTR_WIDTH+:IOCB_ATTR_WIDTH]),
          .request_allow_retry(request_allow_retry[tracker]),
          .line(rt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .home(home_flat[tracker*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH]),
          .watched(rt_watched[tracker]),
          .ready(rt_ready[tracker]),
          .resp(rt_resp_flat[tracker*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH]),
          .poison(rt_poison[tracker]),
          .zero_data(zero_data[tracker]),
          .data_accept(data_accept[tracker]),
          .answer_device(answer_device[tracker]),
          .finish(finish[tracker]),
          .err_read(err_read[tracker]),
          .err_poison(err_poison[tracker]),
          .err_timeout(err_timeout[tracker]),
          .atomic_done(atomic_done[tracker]),
          .alloc_id(alloc_id_reg[GROUP*ID_WIDTH+:ID_WIDTH]),
          .alloc_tag(alloc_tag_reg[GROUP*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .id(id_flat[tracker*ID_WIDTH+:ID_WIDTH]),
          .tag(tag_flat[tracker*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .hold_writes(hold_writes[tracker]),
          .hold_waiting_writes(hold_waiting_writes[tracker])
      );

      assign atomic_mark[tracker] = atomic_valid &
          (rt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] == atomic_line);
    end
  endgenerate

  // REQUEST PICK
  wire [RT_INDEX_WIDTH-1:0] pick_index;

  iocb_rr_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_request_picker (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(pick_load),
      .grant(pick_grant),
      .valid(pick_valid),
      .index(pick_index)
  );

  // PICKED FIELDS
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] pick_opcode;
  reg [IOCB_ATTR_WIDTH-1:0] pick_attr;
  reg [LINE_ADDR_WIDTH-1:0] pick_line;
  reg [IOCB_HOME_WIDTH-1:0] pick_home;
  reg pick_allow_retry;
  integer select;

  always @* begin
    pick_opcode = {IOCB_FAB_OPCODE_WIDTH{1'b0}};
    pick_attr = {IOCB_ATTR_WIDTH{1'b0}};
    pick_line = {LINE_ADDR_WIDTH{1'b0}};
    pick_home = {IOCB_HOME_WIDTH{1'b0}};
    pick_allow_retry = 1'b0;
    for (select = 0; select < READ_TRACKERS; select = select + 1) begin
      pick_opcode = pick_opcode | (request_opcode_flat[select*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH] &
          {IOCB_FAB_OPCODE_WIDTH{pick_grant[select]}});
      pick_attr = pick_attr | (request_attr_flat[select*IOCB_ATTR_WIDTH+:IOCB_ATTR_WIDTH] &
          {IOCB_ATTR_WIDTH{pick_grant[select]}});
      pick_line = pick_line | (rt_line_flat[select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
          {LINE_ADDR_WIDTH{pick_grant[select]}});
      pick_home = pick_home | (home_flat[select*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] &
          {IOCB_HOME_WIDTH{pick_grant[select]}});
      pick_allow_retry = pick_allow_retry | (request_allow_retry[select] & pick_grant[select]);
    end
  end

  // REQUEST REGISTER
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] rreq_opcode_reg;
  reg [IOCB_HOME_WIDTH-1:0] rreq_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] rreq_line_reg;
  reg [IOCB_ATTR_WIDTH-1:0] rreq_attr_reg;
  reg rreq_allow_retry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rreq_valid_reg <= 1'b0;
    end else if (rreq_free) begin
      rreq_valid_reg <= pick_load | bypass_load;
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      rreq_opcode_reg <= pick_opcode;
      rreq_index_reg <= pick_index;
      rreq_home_reg <= pick_home;
      rreq_line_reg <= pick_line;
      rreq_attr_reg <= pick_attr;
      rreq_allow_retry_reg <= pick_allow_retry;
    end else if (bypass_load) begin
      rreq_opcode_reg <= alloc_request_opcode;
      rreq_index_reg <= rt_alloc_index;
      rreq_home_reg <= alloc_home;
      rreq_line_reg <= rt_alloc_line;
      rreq_attr_reg <= alloc_attr;
      rreq_allow_retry_reg <= 1'b1;
    end
  end

  // REQUEST MASK
  // The byte mask RAM is read for a picked request as it is loaded, and again
  // in every cycle the request waits, because RAM read data lasts one cycle.
  // A request taken straight from rt_alloc keeps the mask in a register,
  // since its row is written in that same cycle.
  reg mask_held_reg;
  reg [IOCB_LINE_BYTES-1:0] mask_held_data_reg;
  wire [IOCB_LINE_BYTES-1:0] mask_read;

  iocb_ram_1r1w #(
      .WIDTH(IOCB_LINE_BYTES),
      .DEPTH(READ_TRACKERS)
  ) u_mask_ram (
      .clk(clk),
      .wr_en(rt_alloc_valid),
      .wr_addr(rt_alloc_index),
      .wr_data(rt_alloc_mask),
      .wr_mask({IOCB_LINE_BYTES{1'b1}}),
      .rd_en(pick_load | rreq_valid_reg),
      .rd_addr(pick_load ? pick_index : rreq_index_reg),
      .rd_data(mask_read)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_held_reg <= 1'b0;
    end else if (pick_load) begin
      mask_held_reg <= 1'b0;
    end else if (bypass_load) begin
      mask_held_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bypass_load) begin
      mask_held_data_reg <= rt_alloc_mask;
    end
  end

  // READ DATA RAM
  // One bank per AXI beat of the line, so that a line is written whole
  wire rdat_write;
  wire [BEATS_PER_LINE*DATA_WIDTH-1:0] bank_data_flat;
  reg [BEAT_INDEX_WIDTH-1:0] read_beat_reg;
  reg read_zero_reg;

  assign rdat_write = |data_accept;

  genvar bank;
  generate
    for (bank = 0; bank < BEATS_PER_LINE; bank = bank + 1) begin : g_bank
      localparam [BEAT_INDEX_WIDTH-1:0] BANK_INDEX = bank;

      iocb_ram_1r1w #(
          .WIDTH(DATA_WIDTH),
          .DEPTH(READ_TRACKERS)
      ) u_data_ram (
          .clk(clk),
          .wr_en(rdat_write),
          .wr_addr(s_rdat_index),
          .wr_data(s_rdat_data[bank*DATA_WIDTH+:DATA_WIDTH]),
          .wr_mask({DATA_WIDTH{1'b1}}),
          .rd_en(rdata_read_valid & (rdata_read_beat == BANK_INDEX)),
          .rd_addr(rdata_read_index),
          .rd_data(bank_data_flat[bank*DATA_WIDTH+:DATA_WIDTH])
      );
    end
  endgenerate

  // Zero for lines without data
  always @(posedge clk) begin
    read_beat_reg <= rdata_read_beat;
    read_zero_reg <= zero_data[rdata_read_index];
  end

  assign rdata_read_data = bank_data_flat[read_beat_reg*DATA_WIDTH+:DATA_WIDTH] &
      {DATA_WIDTH{~read_zero_reg}};

  // ERROR REPORTS AND ATOMIC RESULTS
  iocb_read_tracker_report #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .err_read(err_read),
      .err_poison(err_poison),
      .err_timeout(err_timeout),
      .line_flat(rt_line_flat),
      .id_flat(id_flat),
      .tag_flat(tag_flat),
      .report_read(report_read),
      .report_poison(report_poison),
      .report_timeout(report_timeout),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_line(err_line),
      .err_id(err_id),
      .err_tag(err_tag),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_resp_flat(rt_resp_flat),
      .atomic_done(atomic_done),
      .atomic_done_taken(atomic_done_taken),
      .m_atomic_done_valid(m_atomic_done_valid),
      .m_atomic_done_ready(m_atomic_done_ready),
      .m_atomic_done_index(m_atomic_done_index),
      .m_atomic_done_resp(m_atomic_done_resp)
  );

  // WRITE PROBE
  iocb_read_tracker_probe #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .ar_pending_valid(ar_pending_valid),
      .ar_pending_page(ar_pending_page),
      .line_flat(rt_line_flat),
      .hold_writes(hold_writes),
      .hold_waiting_writes(hold_waiting_writes),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked)
  );

  // DEVICE COMPLETION
  reg device_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      device_done_reg <= 1'b0;
    end else begin
      device_done_reg <= |answer_device;
    end
  end

  // OUTPUTS
  assign rt_free_valid = free_head_valid;
  assign rt_free_index = free_head_index;
  assign rt_device_done_valid = device_done_reg;
  assign m_rreq_valid = rreq_valid_reg;
  assign m_rreq_opcode = rreq_opcode_reg;
  assign m_rreq_index = rreq_index_reg;
  assign m_rreq_home = rreq_home_reg;
  assign m_rreq_line = rreq_line_reg;
  assign m_rreq_attr = rreq_attr_reg;
  assign m_rreq_mask = mask_held_reg ? mask_held_data_reg : mask_read;
  assign m_rreq_allow_retry = rreq_allow_retry_reg;

endmodule
