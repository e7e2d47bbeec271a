module iocb_formal_owner #(
    parameter ADDR_WIDTH = 10,  // 16 lines, enough for every pattern among 4 trackers
    parameter ID_WIDTH = 2,
    parameter WRITE_TRACKERS = 4,
    parameter READ_TRACKERS = 4,
    parameter B_BURSTS = 4,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_line,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_alloc_nosnoop,
    wt_alloc_poison,
    wt_alloc_bidx,
    wt_alloc_rt_index,
    obuf_write_valid,
    obuf_write_index,
    line_done_valid,
    line_done_index,
    line_done_mask,
    wt_may_request,
    wt_reads_in,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    timeout_tick,
    s_atomic_done_valid,
    s_atomic_done_index,
    s_atomic_done_resp,
    m_wreq_ready,
    m_wb_ready,
    m_wb_credits,
    m_ack_ready,
    s_wrsp_valid,
    s_wrsp_opcode,
    s_wrsp_index,
    s_wrsp_error,
    s_wregrant_valid,
    s_wregrant_index,
    s_wdat_valid,
    s_wdat_index,
    s_wdat_poison,
    s_wdat_error,
    s_snp_valid,
    s_snp_opcode,
    s_snp_id,
    s_snp_home,
    s_snp_line,
    m_snprsp_ready,
    rt_line_flat,
    rt_watched
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);

  // Fields of a write-back queue entry, from its low end
  localparam WB_ATOMIC_BIT = RT_INDEX_WIDTH;
  localparam WB_DEVICE_BIT = WB_ATOMIC_BIT + IOCB_OPCODE_WIDTH;
  localparam WB_INDEX_BIT = WB_DEVICE_BIT + 2 + IOCB_LINE_WIDTH + IOCB_LINE_BYTES + LINE_ADDR_WIDTH +
      IOCB_HOME_WIDTH;

  input wire clk;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire wt_alloc_nosnoop;
  input wire wt_alloc_poison;
  input wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  input wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  input wire obuf_write_valid;
  input wire [WT_INDEX_WIDTH-1:0] obuf_write_index;
  input wire line_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] line_done_index;
  input wire [IOCB_LINE_BYTES-1:0] line_done_mask;
  input wire [WRITE_TRACKERS-1:0] wt_may_request;
  input wire [WRITE_TRACKERS-1:0] wt_reads_in;
  input wire [WRITE_TRACKERS-1:0] wt_may_commit;
  input wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  input wire rt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  input wire rt_probe_blocked;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire timeout_tick;
  input wire s_atomic_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_atomic_done_index;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_atomic_done_resp;
  input wire m_wreq_ready;
  input wire m_wb_ready;
  input wire [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;
  input wire m_ack_ready;
  input wire s_wrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wrsp_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wrsp_error;
  input wire s_wregrant_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  input wire s_wdat_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wdat_index;
  input wire s_wdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wdat_error;
  input wire s_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_snp_line;
  input wire m_snprsp_ready;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  input wire [READ_TRACKERS-1:0] rt_watched;

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // LINE DATA AND HOMES
  // No proved property reads line data, byte enables or homes, so they are
  // held at zero.
  wire [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  wire [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  wire [IOCB_LINE_WIDTH-1:0] s_wdat_data;
  wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;

  assign obuf_write_data = {IOCB_LINE_WIDTH{1'b0}};
  assign obuf_write_mask = {IOCB_LINE_WIDTH{1'b0}};
  assign s_wdat_data = {IOCB_LINE_WIDTH{1'b0}};
  assign cfg_home_table = {(IOCB_HOMES_MAX * IOCB_HOME_WIDTH) {1'b0}};

  // INTERNAL NETS
  wire wt_free_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  wire wt_probe_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  wire snp_release_valid;
  wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  wire snp_hold_valid;
  wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  wire [WRITE_TRACKERS-1:0] wt_busy;
  wire [WRITE_TRACKERS-1:0] wt_holdable;
  wire [WRITE_TRACKERS-1:0] wt_releasable;
  wire wt_commit_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  wire wt_retire_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  wire wt_bdone_valid;
  wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;
  wire s_atomic_done_ready;
  wire m_wreq_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  wire [WT_INDEX_WIDTH-1:0] m_wreq_index;
  wire [IOCB_HOME_WIDTH-1:0] m_wreq_home;
  wire [LINE_ADDR_WIDTH-1:0] m_wreq_line;
  wire [IOCB_ATTR_WIDTH-1:0] m_wreq_attr;
  wire m_wreq_allow_retry;
  wire m_wb_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wb_opcode;
  wire [WT_INDEX_WIDTH-1:0] m_wb_index;
  wire [IOCB_HOME_WIDTH-1:0] m_wb_home;
  wire [LINE_ADDR_WIDTH-1:0] m_wb_line;
  wire [IOCB_LINE_BYTES-1:0] m_wb_mask;
  wire [IOCB_LINE_WIDTH-1:0] m_wb_data;
  wire m_wb_poison;
  wire m_wb_comp;
  wire m_wb_reserved;
  wire [IOCB_OPCODE_WIDTH-1:0] m_wb_atomic;
  wire [RT_INDEX_WIDTH-1:0] m_wb_rt_index;
  wire m_ack_valid;
  wire [WT_INDEX_WIDTH-1:0] m_ack_index;
  wire [IOCB_HOME_WIDTH-1:0] m_ack_home;
  wire err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  wire [LINE_ADDR_WIDTH-1:0] err_line;
  wire [ID_WIDTH-1:0] err_id;
  wire [IOCB_TAG_WIDTH-1:0] err_tag;
  wire [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] err_counts;
  wire [READ_TRACKERS-1:0] snp_mark;
  wire m_snprsp_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_snprsp_opcode;
  wire [IOCB_SNOOP_ID_WIDTH-1:0] m_snprsp_id;
  wire [IOCB_HOME_WIDTH-1:0] m_snprsp_home;
  wire snp_retire_valid;
  wire snp_retire_held;

  // UNITS
  iocb_snoop_engine #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .SNOOP_DEPTH(SNOOP_DEPTH)
  ) u_snoop_engine (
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

  iocb_write_tracker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_write_tracker (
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
      .wt_alloc_id({ID_WIDTH{1'b0}}),
      .wt_alloc_tag({IOCB_TAG_WIDTH{1'b0}}),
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

endmodule
