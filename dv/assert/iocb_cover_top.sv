module iocb_cover_top #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_axi_awvalid,
    input logic                                     s_axi_awready,
    input logic [ADDR_WIDTH-1:0]                    s_axi_awaddr,
    input logic [7:0]                               s_axi_awlen,
    input logic [2:0]                               s_axi_awsize,
    input logic [1:0]                               s_axi_awburst,
    input logic [23:0]                              s_axi_awuser,
    input logic                                     s_axi_arvalid,
    input logic                                     s_axi_arready,
    input logic [ADDR_WIDTH-1:0]                    s_axi_araddr,
    input logic [7:0]                               s_axi_arlen,
    input logic [2:0]                               s_axi_arsize,
    input logic [1:0]                               s_axi_arburst,
    input logic                                     s_axi_rvalid,
    input logic                                     s_axi_rready,
    input logic [ID_WIDTH-1:0]                      s_axi_rid,
    input logic                                     s_axi_rlast,
    input logic                                     m_fab_rreq_valid,
    input logic [3:0]                               m_fab_rreq_opcode,
    input logic                                     m_fab_wreq_valid,
    input logic [3:0]                               m_fab_wreq_opcode,
    input logic                                     m_fab_dat_valid,
    input logic [3:0]                               m_fab_dat_opcode,
    input logic                                     m_fab_rsp_valid,
    input logic [3:0]                               m_fab_rsp_opcode,
    input logic                                     s_fab_snp_valid,
    input logic [3:0]                               s_fab_snp_opcode,
    input logic                                     s_fab_rsp_valid,
    input logic [3:0]                               s_fab_rsp_opcode,
    input logic [8:0]                               s_fab_rsp_txn,
    input logic                                     s_fab_rsp_class,
    input logic                                     s_fab_dat_valid,
    input logic [3:0]                               s_fab_dat_opcode,
    input logic                                     wreq_valid,
    input logic                                     wreq_ready,
    input logic [$clog2(WRITE_TRACKERS)-1:0]        wreq_index,
    input logic                                     wrsp_valid,
    input logic [3:0]                               wrsp_opcode,
    input logic [$clog2(WRITE_TRACKERS)-1:0]        wrsp_index,
    input logic                                     rdat_valid,
    input logic [$clog2(READ_TRACKERS)-1:0]         rdat_index,
    input logic                                     rdat_poison,
    input logic [WRITE_TRACKERS-1:0]                wt_busy,
    input logic                                     wt_alloc_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0]        wt_alloc_index,
    input logic [WRITE_TRACKERS*ID_WIDTH-1:0]       wt_id_flat,
    input logic [WRITE_TRACKERS*(ADDR_WIDTH-6)-1:0] wt_line_flat,
    input logic [READ_TRACKERS*ID_WIDTH-1:0]        rt_id_flat,
    input logic                                     line_done_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0]        line_done_index,
    input logic [63:0]                              line_done_mask,
    input logic                                     snp_hold_valid,
    input logic                                     snp_release_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0]        snp_release_index,
    input logic [READ_TRACKERS-1:0]                 snp_mark,
    input logic                                     wb_valid,
    input logic                                     wb_ready,
    input logic                                     wb_reserved,
    input logic                                     wt_go_valid,
    input logic                                     rt_go_valid,
    input logic                                     dev_go_write
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - 6;
  localparam BUS_SIZE = $clog2(DATA_WIDTH / 8);

  localparam [3:0] STATE_FREE = 4'd0;
  localparam [3:0] STATE_FILL = 4'd1;
  localparam [3:0] STATE_ASK = 4'd2;
  localparam [3:0] STATE_SENT = 4'd3;
  localparam [3:0] STATE_RETRIED = 4'd4;
  localparam [3:0] STATE_RESEND = 4'd5;
  localparam [3:0] STATE_GRANTED = 4'd6;
  localparam [3:0] STATE_DRAIN = 4'd10;

  localparam [3:0] AXOP_BARRIER = 4'h3;
  localparam [3:0] AXOP_ADD = 4'h4;
  localparam [3:0] AXOP_SWAP = 4'h5;
  localparam [3:0] AXOP_CAS = 4'h6;

  // DEVICE HEAD
  logic dev_go_valid;

  assign dev_go_valid = wt_go_valid || rt_go_valid;

  // ENTRY STATES
  logic [3:0] write_state[WRITE_TRACKERS];

  for (genvar tracker = 0; tracker < WRITE_TRACKERS; tracker++) begin : g_write_state
    assign write_state[tracker] = u_write_tracker.g_tracker[tracker].u_entry.state_reg;
  end

  // UNIT INTERNALS
  logic snoop_decide;
  logic snoop_commit_now;
  logic [3:0] snoop_opcode;
  logic [WRITE_TRACKERS-1:0] snoop_write_hit;
  logic [WRITE_TRACKERS-1:0] snoop_hold_hits;
  logic [WRITE_TRACKERS-1:0] snoop_release_hits;
  logic log_capture;
  logic log_clear;
  logic [3:0] log_event_type;
  logic held_commit;
  logic continuation_commit;
  logic pick_commit;
  logic [1:0] writeback_queue_count;
  logic [3:0] barriers_valid;
  logic write_trackers_free;
  logic read_trackers_free;
  logic b_bursts_free;
  logic r_bursts_free;

  assign snoop_decide = u_snoop_engine.decide;
  assign snoop_commit_now = u_snoop_engine.commit_now;
  assign snoop_opcode = u_snoop_engine.stage_opcode_reg;
  assign snoop_write_hit = u_snoop_engine.write_hit_reg & wt_busy;
  assign snoop_hold_hits = u_snoop_engine.hold_hits;
  assign snoop_release_hits = u_snoop_engine.release_hits;
  assign log_capture = u_error_unit.log_capture;
  assign log_clear = u_error_unit.log_clear;
  assign log_event_type = u_error_unit.event_type_reg;
  assign held_commit = u_write_tracker.u_commit.held_go;
  assign continuation_commit = u_write_tracker.u_commit.continuation_go;
  assign pick_commit = u_write_tracker.u_commit.pick_go;
  assign writeback_queue_count = 2'(u_write_tracker.u_writeback.normal_count);
  assign barriers_valid = 4'(u_maint_atomic.barrier_valid_reg);
  assign write_trackers_free = u_write_tracker.u_free_list.head_valid;
  assign read_trackers_free = u_read_tracker.u_free_list.head_valid;
  assign b_bursts_free = u_resp_rob.u_bresp.u_free_list.head_valid;
  assign r_bursts_free = u_resp_rob.u_rlist.u_free_list.head_valid;

  // TRACKING
  // Every register starts with a random value, so nothing counts before the
  // first reset has ended.
  logic armed = 1'b0;
  logic aw_fire;
  logic ar_fire;
  logic [3:0] aw_opcode;
  logic [11:0] aw_end;
  logic [11:0] ar_end;
  logic snoop_miss;
  logic snoop_hold;
  logic snoop_release;
  logic grant;
  logic retry;

  logic [31:0] request_count;
  logic [31:0] request_stamp[WRITE_TRACKERS];
  logic [31:0] alloc_count;
  logic [31:0] alloc_stamp[WRITE_TRACKERS];
  logic [31:0] last_grant_stamp;
  logic [31:0] reverse_run;
  logic [31:0] oldest_stamp;
  logic oldest_valid;
  logic older_waits;
  logic [WRITE_TRACKERS-1:0] released;
  logic [WRITE_TRACKERS-1:0] asked_again;
  logic [511:0] retry_open;
  logic [(1<<ID_WIDTH)-1:0] r_open;
  logic [(1<<ID_WIDTH)-1:0] last_line_full;
  logic [WT_INDEX_WIDTH-1:0] last_line_tracker[1<<ID_WIDTH];
  logic last_device_valid;
  logic last_device_write;
  logic partial_after_full;
  logic poison_mid_burst;
  logic [ID_WIDTH-1:0] done_id;
  logic [LINE_ADDR_WIDTH-1:0] done_line;
  logic [ID_WIDTH-1:0] poison_id;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_opcode = s_axi_awuser[23:20];
  assign aw_end = 12'(((s_axi_awaddr >> s_axi_awsize) << s_axi_awsize)
      + ((ADDR_WIDTH'(s_axi_awlen) + 1) << s_axi_awsize));
  assign ar_end = 12'(((s_axi_araddr >> s_axi_arsize) << s_axi_arsize)
      + ((ADDR_WIDTH'(s_axi_arlen) + 1) << s_axi_arsize));
  assign snoop_hold = snoop_decide && |snoop_hold_hits;
  assign snoop_release = snoop_decide && |snoop_release_hits;
  assign snoop_miss = snoop_decide && !(|snoop_hold_hits) && !(|snoop_release_hits);
  assign grant = wrsp_valid && wrsp_opcode == 4'h1;
  assign retry = wrsp_valid && wrsp_opcode == 4'h2;
  assign done_id = wt_id_flat[line_done_index*ID_WIDTH+:ID_WIDTH];
  assign done_line = wt_line_flat[line_done_index*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH];
  assign poison_id = rt_id_flat[rdat_index*ID_WIDTH+:ID_WIDTH];

  always_comb begin
    oldest_valid = 1'b0;
    oldest_stamp = '0;
    older_waits = 1'b0;
    for (int tracker = 0; tracker < WRITE_TRACKERS; tracker++) begin
      if (wt_busy[tracker] && (!oldest_valid || alloc_stamp[tracker] < oldest_stamp)) begin
        oldest_valid = 1'b1;
        oldest_stamp = alloc_stamp[tracker];
      end
      if (wt_busy[tracker] && alloc_stamp[tracker] < alloc_stamp[snp_release_index]
          && write_state[tracker] >= STATE_ASK && write_state[tracker] <= STATE_RESEND) begin
        older_waits = 1'b1;
      end
    end
  end

  assign partial_after_full = line_done_valid && line_done_mask != '1 && last_line_full[done_id]
      && wt_busy[last_line_tracker[done_id]] && last_line_tracker[done_id] != line_done_index
      && wt_line_flat[last_line_tracker[done_id]*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] == done_line;
  assign poison_mid_burst = rdat_valid && rdat_poison && r_open[poison_id];

  always @(posedge clk) begin
    armed <= rst_n;
    if (!rst_n) begin
      request_count <= '0;
      alloc_count <= '0;
      last_grant_stamp <= '0;
      reverse_run <= '0;
      released <= '0;
      asked_again <= '0;
      retry_open <= '0;
      r_open <= '0;
      last_line_full <= '0;
      last_device_valid <= 1'b0;
    end else begin
      if (wreq_valid && wreq_ready) begin
        request_count <= request_count + 1;
        request_stamp[wreq_index] <= request_count;
        asked_again[wreq_index] <= released[wreq_index];
      end
      if (wt_alloc_valid) begin
        alloc_count <= alloc_count + 1;
        alloc_stamp[wt_alloc_index] <= alloc_count;
        released[wt_alloc_index] <= 1'b0;
      end
      if (grant) begin
        last_grant_stamp <= request_stamp[wrsp_index];
        reverse_run <= (reverse_run != 0 && request_stamp[wrsp_index] + 1 == last_grant_stamp)
            ? reverse_run + 1 : 1;
        released[wrsp_index] <= 1'b0;
        asked_again[wrsp_index] <= 1'b0;
      end
      if (snp_release_valid) begin
        released[snp_release_index] <= 1'b1;
      end
      if (s_fab_rsp_valid && s_fab_rsp_opcode == 4'h2) begin
        retry_open[s_fab_rsp_txn] <= 1'b1;
      end
      if (s_fab_rsp_valid && s_fab_rsp_opcode == 4'h3) begin
        retry_open[s_fab_rsp_txn] <= 1'b0;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        r_open[s_axi_rid] <= !s_axi_rlast;
      end
      if (line_done_valid) begin
        last_line_full[done_id] <= line_done_mask == '1;
        last_line_tracker[done_id] <= line_done_index;
      end
      if (dev_go_valid) begin
        last_device_valid <= 1'b1;
        last_device_write <= dev_go_write;
      end
    end
  end

  // CORNER CASES OF THE REQUIREMENTS
  corner_snoop_next_write : cover property (@(posedge clk) armed && rst_n && snp_release_valid && older_waits);
  corner_reverse_grants_128 : cover property (@(posedge clk) armed && rst_n && reverse_run >= 128);
  corner_partial_after_full : cover property (@(posedge clk) armed && rst_n && partial_after_full);
  corner_retry_oldest : cover property (@(posedge clk)
      armed && rst_n && retry && oldest_valid && alloc_stamp[wrsp_index] == oldest_stamp);
  corner_poison_mid_burst : cover property (@(posedge clk) armed && rst_n && poison_mid_burst);

  // ERROR LOG
  error_unmapped : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd0);
  error_unsupported : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd1);
  error_grant : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd2);
  error_read : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd3);
  error_completion : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd4);
  error_poison_in : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd5);
  error_poison_out : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd6);
  error_write_timeout : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd7);
  error_read_timeout : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd8);
  error_protocol : cover property (@(posedge clk) armed && rst_n && log_capture && log_event_type == 4'd9);
  error_in_clear_window : cover property (@(posedge clk) armed && rst_n && log_capture && log_clear);

  // FABRIC OPCODES, BRIDGE TO HOME
  request_read_watched : cover property (@(posedge clk) armed && m_fab_rreq_valid && m_fab_rreq_opcode == 4'h1);
  request_read_once : cover property (@(posedge clk) armed && m_fab_rreq_valid && m_fab_rreq_opcode == 4'h2);
  request_read_device : cover property (@(posedge clk) armed && m_fab_rreq_valid && m_fab_rreq_opcode == 4'h3);
  request_clean : cover property (@(posedge clk) armed && m_fab_rreq_valid && m_fab_rreq_opcode == 4'h4);
  request_invalidate : cover property (@(posedge clk) armed && m_fab_rreq_valid && m_fab_rreq_opcode == 4'h5);
  request_own_nodata : cover property (@(posedge clk) armed && m_fab_wreq_valid && m_fab_wreq_opcode == 4'h8);
  request_own_data : cover property (@(posedge clk) armed && m_fab_wreq_valid && m_fab_wreq_opcode == 4'h9);
  data_out_wb_full : cover property (@(posedge clk) armed && m_fab_dat_valid && m_fab_dat_opcode == 4'h1);
  data_out_wb_partial : cover property (@(posedge clk) armed && m_fab_dat_valid && m_fab_dat_opcode == 4'h2);
  data_out_atomic : cover property (@(posedge clk) armed && m_fab_dat_valid && m_fab_dat_opcode == 4'h3);
  response_out_snoop_invalid : cover property (@(posedge clk) armed && m_fab_rsp_valid && m_fab_rsp_opcode == 4'h1);
  response_out_snoop_released : cover property (@(posedge clk) armed && m_fab_rsp_valid && m_fab_rsp_opcode == 4'h2);
  response_out_grant_ack : cover property (@(posedge clk) armed && m_fab_rsp_valid && m_fab_rsp_opcode == 4'h3);

  // FABRIC OPCODES, HOME TO BRIDGE
  snoop_invalidate : cover property (@(posedge clk) armed && s_fab_snp_valid && s_fab_snp_opcode == 4'h1);
  snoop_share : cover property (@(posedge clk) armed && s_fab_snp_valid && s_fab_snp_opcode == 4'h2);
  response_in_grant : cover property (@(posedge clk) armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h1);
  response_in_retry : cover property (@(posedge clk) armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h2);
  response_in_credit_grant : cover property (@(posedge clk) armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h3);
  response_in_completion : cover property (@(posedge clk) armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h4);
  data_in_read_data : cover property (@(posedge clk) armed && s_fab_dat_valid && s_fab_dat_opcode == 4'h1);
  data_in_grant_data : cover property (@(posedge clk) armed && s_fab_dat_valid && s_fab_dat_opcode == 4'h2);
  data_in_atomic_result : cover property (@(posedge clk) armed && s_fab_dat_valid && s_fab_dat_opcode == 4'h3);

  // RETRY
  retry_read_lane : cover property (@(posedge clk)
      armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h2 && s_fab_rsp_class == 1'b0);
  retry_write_lane : cover property (@(posedge clk)
      armed && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h2 && s_fab_rsp_class == 1'b1);
  credit_grant_before_retry : cover property (@(posedge clk)
      armed && rst_n && s_fab_rsp_valid && s_fab_rsp_opcode == 4'h3 && !retry_open[s_fab_rsp_txn]);

  // SNOOP OUTCOMES BY OPCODE
  snoop_hold_invalidate : cover property (@(posedge clk) armed && rst_n && snoop_hold && snoop_opcode == 4'h1);
  snoop_hold_share : cover property (@(posedge clk) armed && rst_n && snoop_hold && snoop_opcode == 4'h2);
  snoop_release_invalidate : cover property (@(posedge clk) armed && rst_n && snoop_release && snoop_opcode == 4'h1);
  snoop_release_share : cover property (@(posedge clk) armed && rst_n && snoop_release && snoop_opcode == 4'h2);
  snoop_miss_invalidate : cover property (@(posedge clk) armed && rst_n && snoop_miss && snoop_opcode == 4'h1);
  snoop_miss_share : cover property (@(posedge clk) armed && rst_n && snoop_miss && snoop_opcode == 4'h2);
  snoop_commit_in_decision : cover property (@(posedge clk) armed && rst_n && snoop_commit_now);

  // SNOOP OUTCOMES BY WRITE TRACKER STATE
  // Only a granted write can be held or released, so a miss is the outcome
  // that meets the other states of a tracker on the line.
  logic [7:0] miss_state_seen;

  always_comb begin
    miss_state_seen = '0;
    for (int tracker = 0; tracker < WRITE_TRACKERS; tracker++) begin
      if (snoop_write_hit[tracker]) begin
        miss_state_seen[0] |= write_state[tracker] == STATE_FILL;
        miss_state_seen[1] |= write_state[tracker] == STATE_ASK;
        miss_state_seen[2] |= write_state[tracker] == STATE_SENT;
        miss_state_seen[3] |= write_state[tracker] == STATE_RETRIED;
        miss_state_seen[4] |= write_state[tracker] == STATE_RESEND;
        miss_state_seen[5] |= write_state[tracker] == STATE_DRAIN;
      end
    end
    miss_state_seen[6] = snoop_write_hit == '0;
  end

  snoop_hold_granted : cover property (@(posedge clk)
      armed && rst_n && snoop_hold && write_state[u_snoop_engine.granted_index] == STATE_GRANTED);
  snoop_release_granted : cover property (@(posedge clk)
      armed && rst_n && snoop_release && write_state[u_snoop_engine.granted_index] == STATE_GRANTED);
  snoop_miss_fill : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[0]);
  snoop_miss_ask : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[1]);
  snoop_miss_sent : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[2]);
  snoop_miss_retried : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[3]);
  snoop_miss_resend : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[4]);
  snoop_miss_drain : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[5]);
  snoop_miss_no_tracker : cover property (@(posedge clk) armed && rst_n && snoop_miss && miss_state_seen[6]);
  release_then_grant : cover property (@(posedge clk) armed && rst_n && grant && asked_again[wrsp_index]);

  // REPLAY MARKS BY SOURCE
  mark_by_invalidate : cover property (@(posedge clk) armed && rst_n && |snp_mark && snoop_opcode == 4'h1);
  mark_by_release : cover property (@(posedge clk) armed && rst_n && |snp_mark && snoop_release);

  // BURST SHAPES
  wrap_first_line_twice : cover property (@(posedge clk) armed && rst_n && ar_fire && s_axi_arburst == 2'd2
      && ((32'(s_axi_arlen) + 1) << s_axi_arsize) > 64 && s_axi_araddr[5:0] != 6'd0);
  narrow_write : cover property (@(posedge clk) armed && rst_n && aw_fire && 32'(s_axi_awsize) < BUS_SIZE);
  narrow_read : cover property (@(posedge clk) armed && rst_n && ar_fire && 32'(s_axi_arsize) < BUS_SIZE);
  write_ends_at_4k : cover property (@(posedge clk)
      armed && rst_n && aw_fire && s_axi_awburst == 2'd1 && aw_end == 12'd0);
  read_ends_at_4k : cover property (@(posedge clk)
      armed && rst_n && ar_fire && s_axi_arburst == 2'd1 && ar_end == 12'd0);

  // COMMITS AND WRITE-BACK
  commit_held_queue : cover property (@(posedge clk) armed && rst_n && held_commit);
  commit_chain_successor : cover property (@(posedge clk) armed && rst_n && continuation_commit);
  commit_full_pick : cover property (@(posedge clk) armed && rst_n && pick_commit);
  // A normal write-back is queued only with a data credit in hand, so the
  // queue drains at once and counts as full with two entries waiting.
  writeback_queue_full : cover property (@(posedge clk) armed && rst_n && writeback_queue_count >= 2'd2);
  writeback_reserved_credit : cover property (@(posedge clk) armed && rst_n && wb_valid && wb_ready && wb_reserved);

  // BARRIERS AND DEVICE ORDER
  barrier_fifth_waits : cover property (@(posedge clk) armed && rst_n && &barriers_valid
      && s_axi_awvalid && !s_axi_awready && aw_opcode == AXOP_BARRIER);
  device_read_after_write : cover property (@(posedge clk)
      armed && rst_n && dev_go_valid && !dev_go_write && last_device_valid && last_device_write);
  device_write_after_read : cover property (@(posedge clk)
      armed && rst_n && dev_go_valid && dev_go_write && last_device_valid && !last_device_write);

  // ATOMIC OPCODES AND SIZES
  atomic_add_4 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_ADD && s_axi_awsize == 3'd2);
  atomic_add_8 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_ADD && s_axi_awsize == 3'd3);
  atomic_swap_4 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_SWAP && s_axi_awsize == 3'd2);
  atomic_swap_8 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_SWAP && s_axi_awsize == 3'd3);
  atomic_cas_4 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_CAS && s_axi_awsize == 3'd2);
  atomic_cas_8 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_CAS && s_axi_awsize == 3'd3);
  atomic_cas_16 : cover property (@(posedge clk) armed && rst_n && aw_fire && aw_opcode == AXOP_CAS && s_axi_awsize == 3'd4);

  // OCCUPANCY AT EACH BUILD
  all_write_trackers_small : cover property (@(posedge clk)
      armed && rst_n && WRITE_TRACKERS == 8 && !write_trackers_free);
  all_write_trackers_mid : cover property (@(posedge clk)
      armed && rst_n && WRITE_TRACKERS == 16 && !write_trackers_free);
  all_write_trackers_full : cover property (@(posedge clk)
      armed && rst_n && WRITE_TRACKERS == 128 && !write_trackers_free);
  all_read_trackers_small : cover property (@(posedge clk)
      armed && rst_n && READ_TRACKERS == 8 && !read_trackers_free);
  all_read_trackers_mid : cover property (@(posedge clk)
      armed && rst_n && READ_TRACKERS == 32 && !read_trackers_free);
  all_read_trackers_full : cover property (@(posedge clk)
      armed && rst_n && READ_TRACKERS == 256 && !read_trackers_free);
  b_table_full : cover property (@(posedge clk) armed && rst_n && !b_bursts_free);
  r_table_full : cover property (@(posedge clk) armed && rst_n && !r_bursts_free);

endmodule

bind iocb_top iocb_cover_top #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH),
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS)
) u_cover_top (
    .*
);
