module iocb_formal_read #(
    parameter ADDR_WIDTH = 10,  // 16 lines, enough for every pattern among 4 trackers
    parameter ID_WIDTH = 2,
    parameter DATA_WIDTH = 64,
    parameter WRITE_TRACKERS = 4,
    parameter READ_TRACKERS = 4
) (
    clk,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_wt_index,
    rt_alloc_may_issue,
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
    m_atomic_done_ready,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    timeout_tick,
    rt_release_valid,
    rt_release_index,
    rdata_read_valid,
    rdata_read_index,
    rdata_read_beat,
    m_rreq_ready,
    m_rreq_spare,
    s_rrsp_valid,
    s_rrsp_opcode,
    s_rrsp_index,
    s_rrsp_error,
    s_rregrant_valid,
    s_rregrant_index,
    s_rdat_valid,
    s_rdat_index,
    s_rdat_poison,
    s_rdat_error
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam PAGE_WIDTH = (ADDR_WIDTH > IOCB_PAGE_OFFSET) ? ADDR_WIDTH - IOCB_PAGE_OFFSET : 1;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;

  input wire clk;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire rt_alloc_nosnoop;
  input wire rt_alloc_relaxed;
  input wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  input wire rt_alloc_may_issue;
  input wire rt_link_valid;
  input wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  input wire rt_link_may_issue;
  input wire wt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  input wire wt_probe_aged;
  input wire wt_probe_free;
  input wire [3:0] ar_pending_valid;
  input wire [4*PAGE_WIDTH-1:0] ar_pending_page;
  input wire rt_alloc_order_point;
  input wire [READ_TRACKERS-1:0] rt_may_issue;
  input wire [READ_TRACKERS-1:0] rt_order_point;
  input wire [READ_TRACKERS-1:0] snp_mark;
  input wire wt_commit_valid;
  input wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  input wire atomic_sent_valid;
  input wire [RT_INDEX_WIDTH-1:0] atomic_sent_index;
  input wire [LINE_ADDR_WIDTH-1:0] atomic_sent_line;
  input wire atomic_bsent_valid;
  input wire [RT_INDEX_WIDTH-1:0] atomic_bsent_index;
  input wire m_atomic_done_ready;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire timeout_tick;
  input wire rt_release_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  input wire rdata_read_valid;
  input wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  input wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  input wire m_rreq_ready;
  input wire m_rreq_spare;
  input wire s_rrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_rrsp_opcode;
  input wire [RT_INDEX_WIDTH-1:0] s_rrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rrsp_error;
  input wire s_rregrant_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rregrant_index;
  input wire s_rdat_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rdat_index;
  input wire s_rdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rdat_error;

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // LINE DATA, MASKS, HOMES AND REPORT FIELDS
  // No proved property reads line data, byte masks, homes or the ID and tag
  // of an error report, so they are held at zero.
  wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  wire [ID_WIDTH-1:0] rt_alloc_id;
  wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;
  wire [IOCB_LINE_WIDTH-1:0] s_rdat_data;
  wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;

  assign rt_alloc_mask = {IOCB_LINE_BYTES{1'b0}};
  assign rt_alloc_id = {ID_WIDTH{1'b0}};
  assign rt_alloc_tag = {IOCB_TAG_WIDTH{1'b0}};
  assign s_rdat_data = {IOCB_LINE_WIDTH{1'b0}};
  assign cfg_home_table = {(IOCB_HOMES_MAX * IOCB_HOME_WIDTH) {1'b0}};

  // OUTPUTS OF THE READ TRACKER
  wire rt_free_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  wire m_atomic_done_valid;
  wire [WT_INDEX_WIDTH-1:0] m_atomic_done_index;
  wire [IOCB_AXI_RESP_WIDTH-1:0] m_atomic_done_resp;
  wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  wire [READ_TRACKERS-1:0] rt_watched;
  wire [READ_TRACKERS-1:0] rt_ready;
  wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  wire [READ_TRACKERS-1:0] rt_poison;
  wire [DATA_WIDTH-1:0] rdata_read_data;
  wire rt_device_done_valid;
  wire m_rreq_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rreq_opcode;
  wire [RT_INDEX_WIDTH-1:0] m_rreq_index;
  wire [IOCB_HOME_WIDTH-1:0] m_rreq_home;
  wire [LINE_ADDR_WIDTH-1:0] m_rreq_line;
  wire [IOCB_ATTR_WIDTH-1:0] m_rreq_attr;
  wire [IOCB_LINE_BYTES-1:0] m_rreq_mask;
  wire m_rreq_allow_retry;
  wire rt_probe_valid;
  wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  wire rt_probe_blocked;
  wire err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  wire [LINE_ADDR_WIDTH-1:0] err_line;
  wire [ID_WIDTH-1:0] err_id;
  wire [IOCB_TAG_WIDTH-1:0] err_tag;

  iocb_read_tracker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_read_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_rtype(rt_alloc_rtype),
      .rt_alloc_nosnoop(rt_alloc_nosnoop),
      .rt_alloc_relaxed(rt_alloc_relaxed),
      .rt_alloc_mask(rt_alloc_mask),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_alloc_order_point(rt_alloc_order_point),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .snp_mark(snp_mark),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_line(wt_commit_line),
      .atomic_sent_valid(atomic_sent_valid),
      .atomic_sent_index(atomic_sent_index),
      .atomic_sent_line(atomic_sent_line),
      .atomic_bsent_valid(atomic_bsent_valid),
      .atomic_bsent_index(atomic_bsent_index),
      .m_atomic_done_valid(m_atomic_done_valid),
      .m_atomic_done_ready(m_atomic_done_ready),
      .m_atomic_done_index(m_atomic_done_index),
      .m_atomic_done_resp(m_atomic_done_resp),
      .dev_go_valid(dev_go_valid),
      .dev_go_write(dev_go_write),
      .dev_go_index(dev_go_index),
      .cfg_home_table(cfg_home_table),
      .timeout_tick(timeout_tick),
      .rt_line_flat(rt_line_flat),
      .rt_watched(rt_watched),
      .rt_ready(rt_ready),
      .rt_resp_flat(rt_resp_flat),
      .rt_poison(rt_poison),
      .rt_release_valid(rt_release_valid),
      .rt_release_index(rt_release_index),
      .rdata_read_valid(rdata_read_valid),
      .rdata_read_index(rdata_read_index),
      .rdata_read_beat(rdata_read_beat),
      .rdata_read_data(rdata_read_data),
      .rt_device_done_valid(rt_device_done_valid),
      .m_rreq_valid(m_rreq_valid),
      .m_rreq_ready(m_rreq_ready),
      .m_rreq_spare(m_rreq_spare),
      .m_rreq_opcode(m_rreq_opcode),
      .m_rreq_index(m_rreq_index),
      .m_rreq_home(m_rreq_home),
      .m_rreq_line(m_rreq_line),
      .m_rreq_attr(m_rreq_attr),
      .m_rreq_mask(m_rreq_mask),
      .m_rreq_allow_retry(m_rreq_allow_retry),
      .s_rrsp_valid(s_rrsp_valid),
      .s_rrsp_opcode(s_rrsp_opcode),
      .s_rrsp_index(s_rrsp_index),
      .s_rrsp_error(s_rrsp_error),
      .s_rregrant_valid(s_rregrant_valid),
      .s_rregrant_index(s_rregrant_index),
      .s_rdat_valid(s_rdat_valid),
      .s_rdat_index(s_rdat_index),
      .s_rdat_data(s_rdat_data),
      .s_rdat_poison(s_rdat_poison),
      .s_rdat_error(s_rdat_error),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_line(err_line),
      .err_id(err_id),
      .err_tag(err_tag),
      .rt_alloc_id(rt_alloc_id),
      .rt_alloc_tag(rt_alloc_tag),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .ar_pending_valid(ar_pending_valid),
      .ar_pending_page(ar_pending_page),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked)
  );

endmodule
