// Write trackers with the ownership buffer, ownership requests and in-order commit.
module iocb_write_tracker #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter B_BURSTS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_line,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_alloc_nosnoop,
    wt_alloc_poison,
    wt_alloc_bidx,
    wt_alloc_rt_index,
    wt_alloc_id,
    wt_alloc_tag,
    obuf_write_valid,
    obuf_write_index,
    obuf_write_data,
    obuf_write_mask,
    line_done_valid,
    line_done_index,
    line_done_mask,
    wt_may_request,
    wt_reads_in,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    wt_probe_valid,
    wt_probe_index,
    wt_probe_line,
    wt_probe_aged,
    wt_probe_free,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    snp_release_valid,
    snp_release_index,
    snp_hold_valid,
    snp_hold_index,
    cfg_home_table,
    timeout_tick,
    wt_line_flat,
    wt_busy,
    wt_holdable,
    wt_releasable,
    wt_commit_valid,
    wt_commit_index,
    wt_commit_line,
    wt_retire_valid,
    wt_retire_index,
    wt_bdone_valid,
    wt_bdone_bidx,
    wt_bdone_resp,
    wt_bdone_rt_index,
    s_atomic_done_valid,
    s_atomic_done_ready,
    s_atomic_done_index,
    s_atomic_done_resp,
    m_wreq_valid,
    m_wreq_ready,
    m_wreq_opcode,
    m_wreq_index,
    m_wreq_home,
    m_wreq_line,
    m_wreq_attr,
    m_wreq_allow_retry,
    m_wb_valid,
    m_wb_ready,
    m_wb_opcode,
    m_wb_index,
    m_wb_home,
    m_wb_line,
    m_wb_mask,
    m_wb_data,
    m_wb_poison,
    m_wb_comp,
    m_wb_reserved,
    m_wb_atomic,
    m_wb_rt_index,
    m_wb_credits,
    m_ack_valid,
    m_ack_ready,
    m_ack_index,
    m_ack_home,
    s_wrsp_valid,
    s_wrsp_opcode,
    s_wrsp_index,
    s_wrsp_error,
    s_wregrant_valid,
    s_wregrant_index,
    s_wdat_valid,
    s_wdat_index,
    s_wdat_data,
    s_wdat_poison,
    s_wdat_error,
    err_valid,
    err_type,
    err_line,
    err_id,
    err_tag,
    err_counts
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);  // two protocol events per tracker

  input wire clk;
  input wire rst_n;
  output wire wt_free_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire wt_alloc_nosnoop;
  input wire wt_alloc_poison;
  input wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  input wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  input wire [ID_WIDTH-1:0] wt_alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  input wire obuf_write_valid;
  input wire [WT_INDEX_WIDTH-1:0] obuf_write_index;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  input wire line_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] line_done_index;
  input wire [IOCB_LINE_BYTES-1:0] line_done_mask;
  input wire [WRITE_TRACKERS-1:0] wt_may_request;
  input wire [WRITE_TRACKERS-1:0] wt_reads_in;  // every older read has reached the table
  input wire [WRITE_TRACKERS-1:0] wt_may_commit;
  input wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;

  // READ PROBE
  output wire wt_probe_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  output wire wt_probe_aged;  // every read accepted before the write has reached the table
  output wire wt_probe_free;  // the write may commit as soon as it is granted
  input wire rt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  input wire rt_probe_blocked;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire snp_release_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  input wire snp_hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  input wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  input wire timeout_tick;
  output wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  output wire [WRITE_TRACKERS-1:0] wt_busy;
  output wire [WRITE_TRACKERS-1:0] wt_holdable;
  output wire [WRITE_TRACKERS-1:0] wt_releasable;
  output wire wt_commit_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  output wire wt_retire_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  output wire wt_bdone_valid;
  output wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  output wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;

  // ATOMIC RESULTS
  input wire s_atomic_done_valid;
  output wire s_atomic_done_ready;
  input wire [WT_INDEX_WIDTH-1:0] s_atomic_done_index;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_atomic_done_resp;
  output wire m_wreq_valid;
  input wire m_wreq_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wreq_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wreq_line;
  output wire [IOCB_ATTR_WIDTH-1:0] m_wreq_attr;
  output wire m_wreq_allow_retry;
  output wire m_wb_valid;
  input wire m_wb_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wb_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wb_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wb_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wb_line;
  output wire [IOCB_LINE_BYTES-1:0] m_wb_mask;
  output wire [IOCB_LINE_WIDTH-1:0] m_wb_data;
  output wire m_wb_poison;
  output wire m_wb_comp;
  output wire m_wb_reserved;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_wb_atomic;
  output wire [RT_INDEX_WIDTH-1:0] m_wb_rt_index;
  input wire [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;
  output wire m_ack_valid;
  input wire m_ack_ready;
  output wire [WT_INDEX_WIDTH-1:0] m_ack_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_ack_home;
  input wire s_wrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wrsp_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wrsp_error;
  input wire s_wregrant_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  input wire s_wdat_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wdat_index;
  input wire [IOCB_LINE_WIDTH-1:0] s_wdat_data;
  input wire s_wdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wdat_error;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;
  output wire [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] err_counts;

  localparam FOLD_SLICES = (LINE_ADDR_WIDTH + IOCB_HOME_WIDTH - 1) / IOCB_HOME_WIDTH;
  localparam FOLD_WIDTH = FOLD_SLICES * IOCB_HOME_WIDTH;
  localparam PICK_GROUP = 16;
  localparam integer WRITE_LIMIT_VALUE = WRITE_TRACKERS;
  localparam [DEV_INDEX_WIDTH:0] WRITE_LIMIT = WRITE_LIMIT_VALUE[DEV_INDEX_WIDTH:0];

  function automatic [IOCB_HOME_WIDTH-1:0] line_fold;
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
  wire [WRITE_TRACKERS*ID_WIDTH-1:0] id_flat;
  wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;
  wire [WRITE_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  wire [WRITE_TRACKERS*B_INDEX_WIDTH-1:0] bidx_flat;
  wire [WRITE_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] resp_flat;
  wire [WRITE_TRACKERS*IOCB_ATTR_WIDTH-1:0] attr_flat;
  wire [WRITE_TRACKERS-1:0] full;
  wire [WRITE_TRACKERS-1:0] wb_poison;
  wire [WRITE_TRACKERS-1:0] probe_want;
  wire [WRITE_TRACKERS-1:0] probe_start;
  wire [WRITE_TRACKERS-1:0] probe_done;
  wire [WRITE_TRACKERS-1:0] probe_pass;
  wire [WRITE_TRACKERS-1:0] request;
  wire [WRITE_TRACKERS-1:0] request_allow_retry;
  wire [WRITE_TRACKERS-1:0] granted;
  wire [WRITE_TRACKERS-1:0] device_ready;
  wire [WRITE_TRACKERS-1:0] atomic_ready;
  wire [WRITE_TRACKERS*IOCB_OPCODE_WIDTH-1:0] atomic_flat;
  wire [WRITE_TRACKERS*RT_INDEX_WIDTH-1:0] rt_index_flat;
  wire [WRITE_TRACKERS-1:0] data_expected;
  wire [WRITE_TRACKERS-1:0] answer_device;
  wire [WRITE_TRACKERS-1:0] ack_pending;
  wire [WRITE_TRACKERS-1:0] err_grant;
  wire [WRITE_TRACKERS-1:0] err_poison_in;
  wire [WRITE_TRACKERS-1:0] err_poison_out;
  wire [WRITE_TRACKERS-1:0] err_completion;
  wire [WRITE_TRACKERS-1:0] err_timeout;
  wire [WRITE_TRACKERS-1:0] err_protocol;
  wire [WRITE_TRACKERS-1:0] err_protocol_data;
  wire [WRITE_TRACKERS-1:0] report_grant;
  wire [WRITE_TRACKERS-1:0] report_poison_in;
  wire [WRITE_TRACKERS-1:0] report_poison_out;
  wire [WRITE_TRACKERS-1:0] report_completion;
  wire [WRITE_TRACKERS-1:0] report_timeout;
  wire [WRITE_TRACKERS-1:0] report_protocol;
  wire [WRITE_TRACKERS-1:0] report_protocol_data;
  wire [WRITE_TRACKERS-1:0] finish;
  reg [WRITE_TRACKERS-1:0] write_back_pending_reg;  // committed, write-back not yet taken
  wire [WRITE_TRACKERS-1:0] request_send;
  wire [WRITE_TRACKERS-1:0] commit_onehot;
  wire [WRITE_TRACKERS-1:0] device_issue_onehot;
  wire [WRITE_TRACKERS-1:0] start_onehot;
  wire [WRITE_TRACKERS-1:0] held_onehot;
  wire [WRITE_TRACKERS-1:0] next_onehot;
  wire [WT_INDEX_WIDTH-1:0] start_index;

  // ALLOCATION
  wire [IOCB_HOME_WIDTH-1:0] alloc_fold;
  wire [IOCB_HOME_WIDTH-1:0] alloc_home;

  assign alloc_fold = line_fold(wt_alloc_line);
  assign alloc_home = cfg_home_table[alloc_fold*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH];

  // FREE LIST
  // A tracker that finishes in cycle t is in the free list from t + 1 and can
  // be the head from t + 2, which keeps it out of allocation compares in flight.
  wire free_head_valid;
  wire [WT_INDEX_WIDTH-1:0] free_head_index;

  iocb_free_list #(
      .ENTRIES(WRITE_TRACKERS),
      .PICK_GROUP(PICK_GROUP)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .take(wt_alloc_valid),
      .freed(finish),
      .head_valid(free_head_valid),
      .head_index(free_head_index)
  );

  // REQUEST LAUNCH
  wire request_launch;

  assign request_launch = m_wreq_valid & m_wreq_ready;

  // DEVICE TURN
  // The device queue head is registered here before it fans out to the
  // trackers. For one cycle after a retire the register still names the
  // retired tracker, which is no longer device_ready and so issues nothing.
  reg device_go_reg;
  reg [WT_INDEX_WIDTH-1:0] device_index_reg;
  wire [WT_INDEX_WIDTH-1:0] device_index;
  wire device_valid;
  wire device_launch;

  always @(posedge clk) begin
    if (!rst_n) begin
      device_go_reg <= 1'b0;
      device_index_reg <= {WT_INDEX_WIDTH{1'b0}};
    end else begin
      device_go_reg <= dev_go_valid & dev_go_write & ({1'b0, dev_go_index} < WRITE_LIMIT);
      device_index_reg <= dev_go_index[WT_INDEX_WIDTH-1:0];
    end
  end

  assign device_index = device_index_reg;
  assign device_valid = device_go_reg & device_ready[device_index];
  assign device_launch = m_wb_valid & m_wb_ready & m_wb_comp;

  // ATOMIC PICK
  // Atomics at their ordering point leave through the device issue slot, one
  // per cycle. The pick is registered and checked again when it is used.
  reg atomic_pick_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] atomic_pick_index_reg;
  wire [WRITE_TRACKERS-1:0] atomic_grant;
  wire atomic_any;
  wire [WT_INDEX_WIDTH-1:0] atomic_index;
  wire atomic_valid;
  wire issue_valid;
  wire [WT_INDEX_WIDTH-1:0] issue_index;

  assign atomic_valid = atomic_pick_valid_reg & atomic_ready[atomic_pick_index_reg];
  assign issue_valid = device_valid | atomic_valid;
  assign issue_index = device_valid ? device_index : atomic_pick_index_reg;

  // RETIRE
  // Commits use the retire port at line rate. A device completion waits in
  // device_done_reg and stops commits for one cycle to take the port.
  reg device_done_reg;
  reg [WT_INDEX_WIDTH-1:0] device_done_index_reg;
  wire commit_valid;
  wire [WT_INDEX_WIDTH-1:0] commit_index;
  wire commit_reserved;
  wire device_issue_valid;
  wire retire_valid;
  wire [WT_INDEX_WIDTH-1:0] retire_index;

  assign retire_valid = commit_valid | device_done_reg;
  assign s_atomic_done_ready = ~(|answer_device);
  assign retire_index = device_done_reg ? device_done_index_reg : commit_index;

  // GRANT ACKNOWLEDGEMENT
  wire [WRITE_TRACKERS-1:0] ack_taken;

  iocb_write_tracker_ack #(
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_ack (
      .clk(clk),
      .rst_n(rst_n),
      .pending(ack_pending),
      .home_flat(home_flat),
      .taken(ack_taken),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_index(m_ack_index),
      .m_ack_home(m_ack_home)
  );

  // ANSWER REGISTERS
  // Fabric answers are registered again here, one copy per group of
  // ANSWER_LANES entries, because a single register of the fabric port
  // cannot drive every entry in a cycle. A group copy loads only for an
  // answer to its group, so an entry acts on an answer one cycle after the
  // port. The tick is delayed with them, so an answer in the cycle of a tick
  // still wins. Every copy is a kept iocb_copy_reg, because synthesis would
  // merge plain flops with equal inputs back into one register.
  localparam ANSWER_LANES = (WRITE_TRACKERS < 16) ? WRITE_TRACKERS : 16;
  localparam ANSWER_GROUPS = (WRITE_TRACKERS + ANSWER_LANES - 1) / ANSWER_LANES;
  localparam LANE_WIDTH = $clog2(ANSWER_LANES);

  wire [ANSWER_GROUPS-1:0] group_rsp_valid_reg;
  wire [ANSWER_GROUPS*LANE_WIDTH-1:0] group_rsp_lane_reg;
  wire [ANSWER_GROUPS*IOCB_FAB_OPCODE_WIDTH-1:0] group_rsp_opcode_reg;
  wire [ANSWER_GROUPS*IOCB_FAB_ERROR_WIDTH-1:0] group_rsp_error_reg;
  wire [ANSWER_GROUPS-1:0] group_dat_valid_reg;
  wire [ANSWER_GROUPS*LANE_WIDTH-1:0] group_dat_lane_reg;
  wire [ANSWER_GROUPS-1:0] group_dat_poison_reg;
  wire [ANSWER_GROUPS*IOCB_FAB_ERROR_WIDTH-1:0] group_dat_error_reg;
  wire [ANSWER_GROUPS-1:0] group_regrant_valid_reg;
  wire [ANSWER_GROUPS*LANE_WIDTH-1:0] group_regrant_lane_reg;
  wire [ANSWER_GROUPS-1:0] group_tick_reg;
  reg [WT_INDEX_WIDTH-1:0] answer_index_reg;  // for the device completion

  genvar group;
  generate
    for (group = 0; group < ANSWER_GROUPS; group = group + 1) begin : g_answer
      wire rsp_here;
      wire dat_here;
      wire regrant_here;

      if (ANSWER_GROUPS == 1) begin : g_single
        assign rsp_here = s_wrsp_valid;
        assign dat_here = s_wdat_valid;
        assign regrant_here = s_wregrant_valid;
      end else begin : g_select
        localparam [WT_INDEX_WIDTH-LANE_WIDTH-1:0] GROUP_NUMBER = group;

        assign rsp_here = s_wrsp_valid &
            (s_wrsp_index[WT_INDEX_WIDTH-1:LANE_WIDTH] == GROUP_NUMBER);
        assign dat_here = s_wdat_valid &
            (s_wdat_index[WT_INDEX_WIDTH-1:LANE_WIDTH] == GROUP_NUMBER);
        assign regrant_here = s_wregrant_valid &
            (s_wregrant_index[WT_INDEX_WIDTH-1:LANE_WIDTH] == GROUP_NUMBER);
      end

      iocb_copy_reg #(
          .WIDTH(4),
          .RESET(1)
      ) u_flag_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({rsp_here, dat_here, regrant_here, timeout_tick}),
          .q({group_rsp_valid_reg[group], group_dat_valid_reg[group],
              group_regrant_valid_reg[group], group_tick_reg[group]})
      );

      iocb_copy_reg #(
          .WIDTH(LANE_WIDTH + IOCB_FAB_OPCODE_WIDTH + IOCB_FAB_ERROR_WIDTH),
          .RESET(0)
      ) u_rsp_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(rsp_here),
          .d({s_wrsp_index[LANE_WIDTH-1:0], s_wrsp_opcode, s_wrsp_error}),
          .q({group_rsp_lane_reg[group*LANE_WIDTH+:LANE_WIDTH],
              group_rsp_opcode_reg[group*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH],
              group_rsp_error_reg[group*IOCB_FAB_ERROR_WIDTH+:IOCB_FAB_ERROR_WIDTH]})
      );

      iocb_copy_reg #(
          .WIDTH(LANE_WIDTH + 1 + IOCB_FAB_ERROR_WIDTH),
          .RESET(0)
      ) u_dat_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(dat_here),
          .d({s_wdat_index[LANE_WIDTH-1:0], s_wdat_poison, s_wdat_error}),
          .q({group_dat_lane_reg[group*LANE_WIDTH+:LANE_WIDTH], group_dat_poison_reg[group],
              group_dat_error_reg[group*IOCB_FAB_ERROR_WIDTH+:IOCB_FAB_ERROR_WIDTH]})
      );

      iocb_copy_reg #(
          .WIDTH(LANE_WIDTH),
          .RESET(0)
      ) u_regrant_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(regrant_here),
          .d(s_wregrant_index[LANE_WIDTH-1:0]),
          .q(group_regrant_lane_reg[group*LANE_WIDTH+:LANE_WIDTH])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (s_wrsp_valid) begin
      answer_index_reg <= s_wrsp_index;
    end
  end

  // TRACKERS
  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] TRACKER_INDEX = tracker;
      localparam integer GROUP = tracker / ANSWER_LANES;
      localparam integer LANE_NUMBER = tracker % ANSWER_LANES;
      localparam [LANE_WIDTH-1:0] LANE = LANE_NUMBER[LANE_WIDTH-1:0];

      iocb_write_tracker_entry #(
          .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
          .ID_WIDTH(ID_WIDTH),
          .B_INDEX_WIDTH(B_INDEX_WIDTH),
          .RT_INDEX_WIDTH(RT_INDEX_WIDTH)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_valid(wt_alloc_valid & (wt_alloc_index == TRACKER_INDEX)),
          .alloc_line(wt_alloc_line),
          .alloc_home(alloc_home),
          .alloc_rtype(wt_alloc_rtype),
          .alloc_nosnoop(wt_alloc_nosnoop),
          .alloc_poison(wt_alloc_poison),
          .alloc_bidx(wt_alloc_bidx),
          .alloc_opcode(wt_alloc_opcode),
          .alloc_rt_index(wt_alloc_rt_index),
          .alloc_id(wt_alloc_id),
          .alloc_tag(wt_alloc_tag),
          .line_done_valid(line_done_valid & (line_done_index == TRACKER_INDEX)),
          .line_done_full(&line_done_mask),
          .may_request(wt_may_request[tracker]),
          .may_commit(wt_may_commit[tracker]),
          .probe_start(probe_start[tracker]),
          .probe_done(probe_done[tracker]),
          .probe_pass(probe_pass[tracker]),
          .send_valid(request_send[tracker]),
          .launch_valid((request_launch & (m_wreq_index == TRACKER_INDEX)) |
                        (device_launch & (m_wb_index == TRACKER_INDEX))),
          .rsp_valid(group_rsp_valid_reg[GROUP] &
                     (group_rsp_lane_reg[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE)),
          .rsp_opcode(group_rsp_opcode_reg[GROUP*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH]),
          .rsp_error(group_rsp_error_reg[GROUP*IOCB_FAB_ERROR_WIDTH+:IOCB_FAB_ERROR_WIDTH]),
          .dat_valid(group_dat_valid_reg[GROUP] &
                     (group_dat_lane_reg[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE)),
          .dat_poison(group_dat_poison_reg[GROUP]),
          .dat_error(group_dat_error_reg[GROUP*IOCB_FAB_ERROR_WIDTH+:IOCB_FAB_ERROR_WIDTH]),
          .regrant_valid(group_regrant_valid_reg[GROUP] &
                         (group_regrant_lane_reg[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE)),
          .release_valid(snp_release_valid & (snp_release_index == TRACKER_INDEX)),
          .commit_valid(commit_onehot[tracker]),
          .device_issue_valid(device_issue_onehot[tracker]),
          .retire_valid(retire_valid & (retire_index == TRACKER_INDEX)),
          .atomic_done_valid(s_atomic_done_valid & s_atomic_done_ready &
                             (s_atomic_done_index == TRACKER_INDEX)),
          .atomic_done_resp(s_atomic_done_resp),
          .ack_taken(ack_taken[tracker]),
          .ack_sending(m_ack_valid & (m_ack_index == TRACKER_INDEX)),
          .write_back_pending(write_back_pending_reg[tracker]),
          .report_grant(report_grant[tracker]),
          .report_poison_in(report_poison_in[tracker]),
          .report_poison_out(report_poison_out[tracker]),
          .report_completion(report_completion[tracker]),
          .report_timeout(report_timeout[tracker]),
          .report_protocol(report_protocol[tracker]),
          .report_protocol_data(report_protocol_data[tracker]),
          .timeout_tick(group_tick_reg[GROUP]),
          .busy(wt_busy[tracker]),
          .line(wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .id(id_flat[tracker*ID_WIDTH+:ID_WIDTH]),
          .tag(tag_flat[tracker*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .home(home_flat[tracker*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH]),
          .bidx(bidx_flat[tracker*B_INDEX_WIDTH+:B_INDEX_WIDTH]),
          .resp(resp_flat[tracker*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH]),
          .full(full[tracker]),
          .attr(attr_flat[tracker*IOCB_ATTR_WIDTH+:IOCB_ATTR_WIDTH]),
          .wb_poison(wb_poison[tracker]),
          .probe_want(probe_want[tracker]),
          .request(request[tracker]),
          .request_allow_retry(request_allow_retry[tracker]),
          .granted(granted[tracker]),
          .device_ready(device_ready[tracker]),
          .atomic_ready(atomic_ready[tracker]),
          .atomic(atomic_flat[tracker*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH]),
          .rt_index(rt_index_flat[tracker*RT_INDEX_WIDTH+:RT_INDEX_WIDTH]),
          .data_expected(data_expected[tracker]),
          .answer_device(answer_device[tracker]),
          .ack_pending(ack_pending[tracker]),
          .err_grant(err_grant[tracker]),
          .err_poison_in(err_poison_in[tracker]),
          .err_poison_out(err_poison_out[tracker]),
          .err_completion(err_completion[tracker]),
          .err_timeout(err_timeout[tracker]),
          .err_protocol(err_protocol[tracker]),
          .err_protocol_data(err_protocol_data[tracker]),
          .finish(finish[tracker])
      );
    end
  endgenerate

  // READ PROBE
  iocb_write_tracker_probe #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .want(probe_want),
      .line_flat(wt_line_flat),
      .aged(wt_reads_in),
      .free(wt_may_commit),
      .start_onehot(probe_start),
      .done_onehot(probe_done),
      .pass_onehot(probe_pass),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked)
  );

  // OWNERSHIP REQUESTS
  iocb_write_tracker_request #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .request_allow_retry(request_allow_retry),
      .line_flat(wt_line_flat),
      .home_flat(home_flat),
      .attr_flat(attr_flat),
      .full(full),
      .send_onehot(request_send),
      .m_wreq_valid(m_wreq_valid),
      .m_wreq_ready(m_wreq_ready),
      .m_wreq_opcode(m_wreq_opcode),
      .m_wreq_index(m_wreq_index),
      .m_wreq_home(m_wreq_home),
      .m_wreq_line(m_wreq_line),
      .m_wreq_attr(m_wreq_attr),
      .m_wreq_allow_retry(m_wreq_allow_retry)
  );

  // COMMIT SELECTION
  wire normal_space;
  wire reserved_space;

  iocb_write_tracker_commit #(
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .granted(granted),
      .may_commit(wt_may_commit),
      .chain_valid(wt_chain_valid),
      .chain_index_flat(wt_chain_index_flat),
      .hold_valid(snp_hold_valid),
      .hold_index(snp_hold_index),
      .release_valid(snp_release_valid),
      .release_index(snp_release_index),
      .device_valid(issue_valid),
      .device_index(issue_index),
      .normal_space(normal_space),
      .reserved_space(reserved_space),
      .stall(device_done_reg),
      .holdable(wt_holdable),
      .releasable(wt_releasable),
      .commit_valid(commit_valid),
      .commit_index(commit_index),
      .commit_onehot(commit_onehot),
      .commit_reserved(commit_reserved),
      .device_issue_valid(device_issue_valid),
      .device_issue_onehot(device_issue_onehot),
      .start_onehot(start_onehot),
      .held_onehot(held_onehot),
      .next_onehot(next_onehot),
      .start_index(start_index)
  );

  // START AND RETIRE FIELDS
  wire [WT_INDEX_WIDTH-1:0] read_index;
  wire [LINE_ADDR_WIDTH-1:0] read_line;
  wire [IOCB_HOME_WIDTH-1:0] read_home;
  wire read_full;
  wire read_poison;
  wire [IOCB_OPCODE_WIDTH-1:0] read_atomic;
  wire [RT_INDEX_WIDTH-1:0] read_rt_index;
  wire [RT_INDEX_WIDTH-1:0] bdone_rt_index;
  wire [B_INDEX_WIDTH-1:0] bdone_bidx;
  wire [IOCB_AXI_RESP_WIDTH-1:0] bdone_resp;
  wire [LINE_ADDR_WIDTH-1:0] commit_line;
  wire [WRITE_TRACKERS-1:0] retire_onehot;

  assign retire_onehot = commit_onehot |
      ({{(WRITE_TRACKERS - 1) {1'b0}}, device_done_reg} << device_done_index_reg);

  iocb_write_tracker_select #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .B_INDEX_WIDTH(B_INDEX_WIDTH),
      .RT_INDEX_WIDTH(RT_INDEX_WIDTH)
  ) u_select (
      .clk(clk),
      .rst_n(rst_n),
      .line_flat(wt_line_flat),
      .home_flat(home_flat),
      .full(full),
      .wb_poison(wb_poison),
      .atomic_flat(atomic_flat),
      .rt_index_flat(rt_index_flat),
      .bidx_flat(bidx_flat),
      .resp_flat(resp_flat),
      .start_onehot(start_onehot),
      .retire_onehot(retire_onehot),
      .held_go(commit_reserved),
      .held_onehot(held_onehot),
      .next_onehot(next_onehot),
      .read_index(read_index),
      .read_line(read_line),
      .read_home(read_home),
      .read_full(read_full),
      .read_poison(read_poison),
      .read_atomic(read_atomic),
      .read_rt_index(read_rt_index),
      .bdone_rt_index(bdone_rt_index),
      .bdone_bidx(bdone_bidx),
      .bdone_resp(bdone_resp),
      .commit_line(commit_line)
  );

  // WRITE-BACK PATH
  // Grant data is written at the port, a cycle before its entry takes the
  // answer. data_expected already leaves out an entry that takes another
  // answer in this cycle, so a data message that the entry will drop writes
  // nothing.
  wire grant_write_valid;

  assign grant_write_valid = s_wdat_valid & data_expected[s_wdat_index];

  iocb_write_tracker_writeback #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .obuf_write_valid(obuf_write_valid),
      .obuf_write_index(obuf_write_index),
      .obuf_write_data(obuf_write_data),
      .obuf_write_mask(obuf_write_mask),
      .line_done_valid(line_done_valid),
      .line_done_index(line_done_index),
      .line_done_mask(line_done_mask),
      .grant_write_valid(grant_write_valid),
      .grant_write_index(s_wdat_index),
      .grant_write_data(s_wdat_data),
      .start_valid(commit_valid | device_issue_valid),
      .start_index(start_index),
      .start_issue(device_issue_valid),
      .start_reserved(commit_reserved),
      .read_index(read_index),
      .read_line(read_line),
      .read_home(read_home),
      .read_full(read_full),
      .read_poison(read_poison),
      .read_atomic(read_atomic),
      .read_rt_index(read_rt_index),
      .normal_space(normal_space),
      .reserved_space(reserved_space),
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
      .m_wb_credits(m_wb_credits)
  );

  // WRITE-BACKS IN FLIGHT
  // A committed tracker is not freed until the port takes its write-back.
  wire write_back_sent;
  wire [WRITE_TRACKERS-1:0] write_back_sent_onehot;

  assign write_back_sent = m_wb_valid & m_wb_ready & ~m_wb_comp & ~(|m_wb_atomic);
  assign write_back_sent_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, write_back_sent} << m_wb_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_back_pending_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      write_back_pending_reg <= (write_back_pending_reg & ~write_back_sent_onehot) | commit_onehot;
    end
  end

  // DEVICE COMPLETION AND RETIRE
  reg retire_valid_reg;
  wire device_answered;
  wire [WT_INDEX_WIDTH-1:0] device_answer_index;

  assign device_answered = |answer_device;
  assign device_answer_index = answer_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      device_done_reg <= 1'b0;
      device_done_index_reg <= {WT_INDEX_WIDTH{1'b0}};
    end else if (device_answered) begin
      device_done_reg <= 1'b1;
      device_done_index_reg <= device_answer_index;
    end else if (s_atomic_done_valid) begin
      // An atomic result waits in the read tracker while a completion
      // takes this register.
      device_done_reg <= 1'b1;
      device_done_index_reg <= s_atomic_done_index;
    end else if (device_done_reg) begin
      device_done_reg <= 1'b0;
    end
  end

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_atomic_picker (
      .request(atomic_ready & ~device_issue_onehot),
      .grant(atomic_grant),
      .valid(atomic_any)
  );

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS)
  ) u_atomic_encoder (
      .onehot(atomic_grant),
      .index(atomic_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_pick_valid_reg <= 1'b0;
      atomic_pick_index_reg <= {WT_INDEX_WIDTH{1'b0}};
    end else begin
      atomic_pick_valid_reg <= atomic_any;
      atomic_pick_index_reg <= atomic_index;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= retire_valid;
    end
  end

  // ERROR REPORTS AND COUNTS
  iocb_write_tracker_report #(
      .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .err_grant(err_grant),
      .err_poison_in(err_poison_in),
      .err_poison_out(err_poison_out),
      .err_completion(err_completion),
      .err_timeout(err_timeout),
      .err_protocol(err_protocol),
      .err_protocol_data(err_protocol_data),
      .line_flat(wt_line_flat),
      .id_flat(id_flat),
      .tag_flat(tag_flat),
      .report_grant(report_grant),
      .report_poison_in(report_poison_in),
      .report_poison_out(report_poison_out),
      .report_completion(report_completion),
      .report_timeout(report_timeout),
      .report_protocol(report_protocol),
      .report_protocol_data(report_protocol_data),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_line(err_line),
      .err_id(err_id),
      .err_tag(err_tag),
      .err_counts(err_counts)
  );

  // OUTPUTS
  assign wt_free_valid = free_head_valid;
  assign wt_free_index = free_head_index;
  assign wt_commit_valid = commit_valid;
  assign wt_commit_index = commit_index;
  assign wt_commit_line = commit_line;
  assign wt_retire_valid = retire_valid;
  assign wt_retire_index = retire_index;
  assign wt_bdone_valid = retire_valid_reg;
  assign wt_bdone_bidx = bdone_bidx;
  assign wt_bdone_resp = bdone_resp;
  assign wt_bdone_rt_index = bdone_rt_index;

endmodule
