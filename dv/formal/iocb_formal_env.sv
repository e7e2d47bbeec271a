// HOME AND LINK
// Link and credit rules that every home keeps (H1, H9), on the free fabric
// inputs of the port proof.
module iocb_home_link_env (
    clk,
    rst_n,
    m_fab_link_req,
    m_fab_link_ack,
    s_fab_snp_valid,
    s_fab_snp_credit,
    s_fab_rsp_valid,
    s_fab_rsp_credit,
    s_fab_dat_valid,
    s_fab_dat_credit
);

  input wire clk;
  input wire rst_n;
  input wire m_fab_link_req;
  input wire m_fab_link_ack;
  input wire s_fab_snp_valid;
  input wire s_fab_snp_credit;
  input wire s_fab_rsp_valid;
  input wire s_fab_rsp_credit;
  input wire s_fab_dat_valid;
  input wire s_fab_dat_credit;

  reg link_req_prev = 1'b0;
  reg link_ack_prev = 1'b0;
  reg [8:0] snp_credits;  // held by the home, usable from the cycle after the pulse
  reg [8:0] rsp_credits;
  reg [8:0] dat_credits;
  wire link_up;

  assign link_up = m_fab_link_req & m_fab_link_ack;

  always @(posedge clk) begin
    link_req_prev <= m_fab_link_req;
    link_ack_prev <= m_fab_link_ack;
  end

  always @(posedge clk) begin
    if (!rst_n || !link_up) begin
      snp_credits <= 9'd0;
      rsp_credits <= 9'd0;
      dat_credits <= 9'd0;
    end else begin
      snp_credits <= snp_credits + s_fab_snp_credit - s_fab_snp_valid;
      rsp_credits <= rsp_credits + s_fab_rsp_credit - s_fab_rsp_valid;
      dat_credits <= dat_credits + s_fab_dat_credit - s_fab_dat_valid;
    end
  end

  // LINK
  ack_after_request :
  assume property (@(posedge clk) !(m_fab_link_ack && !link_req_prev));
  ack_kept :
  assume property (@(posedge clk)
      !(link_ack_prev && link_req_prev && m_fab_link_req && !m_fab_link_ack));

  // INBOUND MESSAGES ON CREDIT
  snoop_on_credit :
  assume property (@(posedge clk) !(s_fab_snp_valid && (!link_up || snp_credits == 9'd0)));
  response_on_credit :
  assume property (@(posedge clk) !(s_fab_rsp_valid && (!link_up || rsp_credits == 9'd0)));
  data_on_credit :
  assume property (@(posedge clk) !(s_fab_dat_valid && (!link_up || dat_credits == 9'd0)));

endmodule

// WRITE TRACKER SIDE OF THE PORT PROOF
// The write tracker sends a reserved write-back only for a write that held a
// snoop, and commits a held write within HOLD_COMMIT_LIMIT cycles of the
// hold. The second rule is stated on the age that the snoop answer checker
// keeps for each parking slot (three at the hold), and is shown for the
// write tracker by its own proof. A snoop parked behind the holding snoop of
// its write is younger, so the rule holds for its own age too.
module iocb_port_tracker_env #(
    parameter WRITE_TRACKERS = 4,
    parameter SNOOP_DEPTH = 8,
    parameter HOLD_COMMIT_LIMIT = 12
) (
    clk,
    rst_n,
    snp_hold_valid,
    snp_hold_index,
    parked_waiting,
    parked_age_flat,
    commit_seen,
    wb_valid,
    wb_ready,
    wb_reserved
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam AGE_WIDTH = 6;
  localparam [AGE_WIDTH-1:0] LIMIT = HOLD_COMMIT_LIMIT + 2;

  input wire clk;
  input wire rst_n;
  input wire snp_hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  input wire [SNOOP_DEPTH-1:0] parked_waiting;  // parked, write not yet committed
  input wire [SNOOP_DEPTH*AGE_WIDTH-1:0] parked_age_flat;
  input wire [SNOOP_DEPTH-1:0] commit_seen;
  input wire wb_valid;
  input wire wb_ready;
  input wire wb_reserved;

  reg [4:0] reserve_owed;  // holds not yet matched by a reserved write-back
  wire reserved_send;

  assign reserved_send = wb_valid & wb_ready & wb_reserved;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_owed <= 5'd0;
    end else begin
      reserve_owed <= reserve_owed + snp_hold_valid - reserved_send;
    end
  end

  reserved_after_hold :
  assume property (@(posedge clk) !(wb_valid && wb_reserved && reserve_owed == 5'd0));

  genvar slot;
  generate
    for (slot = 0; slot < SNOOP_DEPTH; slot = slot + 1) begin : g_slot
      held_commits_in_time :
      assume property (@(posedge clk) !(parked_waiting[slot] &&
          parked_age_flat[slot*AGE_WIDTH+:AGE_WIDTH] >= LIMIT && !commit_seen[slot]));
    end
  endgenerate

endmodule

// TRACKER SIDE OF THE ORDERING TABLE PROOF
// A write tracker retires once per allocation, at the earliest three cycles
// after it (a retire always follows an answer from the fabric), and comes
// back to the free list no earlier than two cycles after its retire.
module iocb_order_table_env #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    wt_retire_valid,
    wt_retire_index,
    wt_free_valid,
    wt_free_index,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  input wire [WRITE_TRACKERS-1:0] wt_may_commit;
  input wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;

  reg [WRITE_TRACKERS-1:0] live;
  reg [WRITE_TRACKERS-1:0] retired;
  reg [WRITE_TRACKERS-1:0] allocated;
  reg [WRITE_TRACKERS-1:0] allocated_prev;
  wire [WRITE_TRACKERS-1:0] alloc_onehot;
  wire [WRITE_TRACKERS-1:0] retire_onehot;
  reg chain_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] chain_index_reg;

  assign alloc_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_alloc_valid} << wt_alloc_index;
  assign retire_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_retire_valid} << wt_retire_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {WRITE_TRACKERS{1'b0}};
      retired <= {WRITE_TRACKERS{1'b0}};
      allocated <= {WRITE_TRACKERS{1'b0}};
      allocated_prev <= {WRITE_TRACKERS{1'b0}};
    end else begin
      live <= (live & ~retire_onehot) | alloc_onehot;
      allocated <= alloc_onehot;
      allocated_prev <= allocated;
      retired <= retire_onehot;
    end
  end

  // CHAIN OF THE LAST RETIRE
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_valid_reg <= 1'b0;
    end else begin
      chain_valid_reg <= wt_retire_valid && wt_chain_valid[wt_retire_index];
    end
    chain_index_reg <= wt_chain_index_flat[wt_retire_index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  end

  retire_live :
  assume property (@(posedge clk) !(wt_retire_valid && !live[wt_retire_index]));
  retire_not_young :
  assume property (@(posedge clk) !(wt_retire_valid && (allocated[wt_retire_index] ||
      allocated_prev[wt_retire_index])));
  // The write tracker commits a write that may commit, or the chain successor
  // of the write it committed in the cycle before. The read ordering proof
  // drops this assumption and retires any live write.
  retire_eligible :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(wt_retire_valid && !wt_may_commit[wt_retire_index] &&
        !(chain_valid_reg && chain_index_reg == wt_retire_index)));
  free_unused :
  assume property (@(posedge clk) !(wt_free_valid && (live[wt_free_index] || retired[wt_free_index] ||
      retire_onehot[wt_free_index])));

endmodule

// WRITE TRACKER SIDE OF THE COMMIT SELECTION PROOF
// No write is granted in the first cycle after reset, because a grant
// answers a request. A write stays granted until it commits or is released
// and, once it has committed, is not granted again for GRANT_GAP cycles (it
// must drain, be allocated again, ask and be answered). The snoop engine
// releases only a releasable write and holds only a holdable one, one
// decision per cycle. It holds a write at most once before its commit, and
// parks any later snoop of the line without a hold. A device write is never granted. A granted write that
// may commit keeps that until it commits, because its list only loses older
// entries.
module iocb_commit_env #(
    parameter WRITE_TRACKERS = 4,
    parameter GRANT_GAP = 5
) (
    clk,
    rst_n,
    granted,
    may_commit,
    holdable,
    releasable,
    commit_onehot,
    hold_valid,
    hold_index,
    release_valid,
    release_index,
    device_valid,
    device_index,
    parked
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam GAP_WIDTH = 4;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] granted;
  input wire [WRITE_TRACKERS-1:0] may_commit;
  input wire [WRITE_TRACKERS-1:0] holdable;
  input wire [WRITE_TRACKERS-1:0] releasable;
  input wire [WRITE_TRACKERS-1:0] commit_onehot;
  input wire hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] hold_index;
  input wire release_valid;
  input wire [WT_INDEX_WIDTH-1:0] release_index;
  input wire device_valid;
  input wire [WT_INDEX_WIDTH-1:0] device_index;
  input wire [WRITE_TRACKERS-1:0] parked;  // writes with a parked snoop

  reg [WRITE_TRACKERS-1:0] granted_prev;
  reg [WRITE_TRACKERS-1:0] leave_prev;  // committed or released in the cycle before
  reg [WRITE_TRACKERS-1:0] may_commit_prev;
  reg reset_prev;
  wire [WRITE_TRACKERS-1:0] release_onehot;

  assign release_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, release_valid} << release_index;

  always @(posedge clk) begin
    reset_prev <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_prev <= {WRITE_TRACKERS{1'b0}};
      leave_prev <= {WRITE_TRACKERS{1'b0}};
      may_commit_prev <= {WRITE_TRACKERS{1'b0}};
    end else begin
      granted_prev <= granted;
      leave_prev <= commit_onehot | release_onehot;
      may_commit_prev <= may_commit;
    end
  end

  no_grant_after_reset :
  assume property (@(posedge clk) !(reset_prev && granted != {WRITE_TRACKERS{1'b0}}));
  release_releasable :
  assume property (@(posedge clk) !(release_valid && !releasable[release_index]));
  hold_holdable :
  assume property (@(posedge clk) !(hold_valid && !holdable[hold_index]));
  one_decision :
  assume property (@(posedge clk) !(release_valid && hold_valid));
  device_not_granted :
  assume property (@(posedge clk) !(device_valid && granted[device_index]));

  hold_once :
  assume property (@(posedge clk) !(hold_valid && parked[hold_index]));

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      reg [GAP_WIDTH-1:0] since_commit;

      always @(posedge clk) begin
        if (!rst_n) begin
          since_commit <= {GAP_WIDTH{1'b1}};
        end else if (commit_onehot[tracker]) begin
          since_commit <= {GAP_WIDTH{1'b0}};
        end else if (since_commit != {GAP_WIDTH{1'b1}}) begin
          since_commit <= since_commit + 1'b1;
        end
      end

      granted_until_leave :
      assume property (@(posedge clk)
          !(granted_prev[tracker] && !granted[tracker] && !leave_prev[tracker]));
      granted_leaves :
      assume property (@(posedge clk) !(leave_prev[tracker] && granted[tracker] && granted_prev[tracker]));
      may_commit_kept :
      assume property (@(posedge clk) !(may_commit_prev[tracker] && granted_prev[tracker] &&
          !leave_prev[tracker] && !may_commit[tracker]));
      no_quick_grant :
      assume property (@(posedge clk) !(granted[tracker] && since_commit < GRANT_GAP));
    end
  endgenerate

endmodule

// WRITE TRACKER AND BARRIER SIDE OF THE B PROOF
// Each line of an accepted burst reports its done once, and a barrier
// reports once for its single entry. The lines still owed are the ones the
// B checker counts for each table entry.
module iocb_bresp_env #(
    parameter B_BURSTS = 4
) (
    clk,
    wt_bdone_valid,
    wt_bdone_bidx,
    bar_bdone_valid,
    bar_bdone_bidx,
    remaining_flat
);

  `include "iocb_defs.vh"

  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;

  input wire clk;
  input wire wt_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  input wire bar_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input wire [B_BURSTS*LINE_COUNT_WIDTH-1:0] remaining_flat;

  genvar entry;
  generate
    for (entry = 0; entry < B_BURSTS; entry = entry + 1) begin : g_entry
      wire write_here;
      wire barrier_here;
      wire [LINE_COUNT_WIDTH-1:0] owed;

      assign write_here = wt_bdone_valid && wt_bdone_bidx == entry;
      assign barrier_here = bar_bdone_valid && bar_bdone_bidx == entry;
      assign owed = remaining_flat[entry*LINE_COUNT_WIDTH+:LINE_COUNT_WIDTH];

      done_owed :
      assume property (@(posedge clk)
          !((write_here || barrier_here) && owed < write_here + barrier_here));
    end
  endgenerate

endmodule

// READ LIST SIDE OF THE R BEAT PROOF
// A burst index is started again only after every R beat of its previous
// burst has been sent, because the list frees it at the handshake of the
// last beat.
module iocb_rbeat_env #(
    parameter R_BURSTS = 4
) (
    clk,
    s_start_valid,
    s_start_burst,
    owed_flat
);

  `include "iocb_defs.vh"

  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH + 1;

  input wire clk;
  input wire s_start_valid;
  input wire [R_INDEX_WIDTH-1:0] s_start_burst;
  input wire [R_BURSTS*BEAT_COUNT_WIDTH-1:0] owed_flat;

  start_on_free_burst :
  assume property (@(posedge clk)
      !(s_start_valid && owed_flat[s_start_burst*BEAT_COUNT_WIDTH+:BEAT_COUNT_WIDTH] != 0));

endmodule

// HOME SIDE OF THE OWNERSHIP PROOF
// The home answers each request of a write tracker once, with the answer
// its opcode calls for (H2), and sends a credit grant only to a retried
// request. It grants a line only while no other tracker holds it, counting a
// tracker as holding its line from the grant until its write-back leaves or
// its release is decided (H4, H5). The real home learns of a release only
// when SNOOP_RELEASED arrives, later than this, so the rule here allows
// every grant that the home can send. The ordering table allocates the head
// of the free list, and the front end reports the last beat of each line
// once, and an atomic is never allocated in a device region, because the
// front end refuses it. An atomic result comes only for an ATOMIC message
// that left. The
// home sends a snoop only while fewer than SNOOP_DEPTH of its snoops are
// unanswered, which the snoop credits guarantee (H9 and the reserve rule).
module iocb_owner_home_env #(
    parameter WRITE_TRACKERS = 4,
    parameter LINE_ADDR_WIDTH = 42,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_opcode,
    wt_alloc_rtype,
    line_done_valid,
    line_done_index,
    wt_line_flat,
    m_wreq_valid,
    m_wreq_ready,
    m_wreq_opcode,
    m_wreq_index,
    m_wreq_allow_retry,
    m_wb_valid,
    m_wb_ready,
    m_wb_index,
    m_wb_comp,
    m_wb_atomic,
    s_wrsp_valid,
    s_wrsp_opcode,
    s_wrsp_index,
    s_wregrant_valid,
    s_wregrant_index,
    s_wdat_valid,
    s_wdat_index,
    snp_release_valid,
    snp_release_index,
    s_atomic_done_valid,
    s_atomic_done_ready,
    s_atomic_done_index,
    s_snp_valid,
    m_snprsp_valid,
    m_snprsp_ready
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam INSIDE_WIDTH = $clog2(SNOOP_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire line_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] line_done_index;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire m_wreq_valid;
  input wire m_wreq_ready;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  input wire [WT_INDEX_WIDTH-1:0] m_wreq_index;
  input wire m_wreq_allow_retry;
  input wire m_wb_valid;
  input wire m_wb_ready;
  input wire [WT_INDEX_WIDTH-1:0] m_wb_index;
  input wire m_wb_comp;
  input wire [IOCB_OPCODE_WIDTH-1:0] m_wb_atomic;
  input wire s_wrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wrsp_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  input wire s_wregrant_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  input wire s_wdat_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wdat_index;
  input wire snp_release_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  input wire s_atomic_done_valid;
  input wire s_atomic_done_ready;
  input wire [WT_INDEX_WIDTH-1:0] s_atomic_done_index;
  input wire s_snp_valid;
  input wire m_snprsp_valid;
  input wire m_snprsp_ready;

  reg [INSIDE_WIDTH-1:0] snoops_inside;  // sent by the home, not yet answered

  always @(posedge clk) begin
    if (!rst_n) begin
      snoops_inside <= {INSIDE_WIDTH{1'b0}};
    end else begin
      snoops_inside <= snoops_inside + s_snp_valid - (m_snprsp_valid & m_snprsp_ready);
    end
  end

  snoop_on_credit :
  assume property (@(posedge clk) !(s_snp_valid && snoops_inside >= SNOOP_DEPTH));

  wire request_sent;
  wire data_sent;
  wire [WRITE_TRACKERS-1:0] grant_onehot;
  wire [WRITE_TRACKERS-1:0] holding_flat;

  assign request_sent = m_wreq_valid & m_wreq_ready;
  assign data_sent = m_wb_valid & m_wb_ready;

  genvar tracker;
  genvar other;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] INDEX = tracker;
      reg asked;  // ownership request at the home, not yet answered
      reg asked_data;
      reg asked_retry;
      reg device_sent;  // device write at the home, not yet completed
      reg retried;  // RETRY taken, credit grant not yet sent
      reg atomic_sent;
      reg filling;
      reg holding;  // as the home sees it
      wire request_here;
      wire rsp_here;
      wire dat_here;
      wire release_here;
      wire write_back_here;

      assign request_here = request_sent && m_wreq_index == INDEX;
      assign rsp_here = s_wrsp_valid && s_wrsp_index == INDEX;
      assign dat_here = s_wdat_valid && s_wdat_index == INDEX;
      assign release_here = snp_release_valid && snp_release_index == INDEX;
      assign write_back_here = data_sent && m_wb_index == INDEX && !m_wb_comp && m_wb_atomic == 0;
      assign grant_onehot[tracker] = (rsp_here && s_wrsp_opcode == IOCB_RSP_GRANT) || dat_here;
      assign holding_flat[tracker] = holding;

      always @(posedge clk) begin
        if (!rst_n) begin
          asked <= 1'b0;
          asked_data <= 1'b0;
          asked_retry <= 1'b0;
          device_sent <= 1'b0;
          retried <= 1'b0;
          atomic_sent <= 1'b0;
          filling <= 1'b0;
          holding <= 1'b0;
        end else begin
          if (request_here) begin
            asked <= 1'b1;
            asked_data <= m_wreq_opcode == IOCB_REQ_OWN_DATA;
            asked_retry <= m_wreq_allow_retry;
          end else if (rsp_here || dat_here) begin
            asked <= 1'b0;
          end
          if (data_sent && m_wb_index == INDEX && m_wb_comp) begin
            device_sent <= 1'b1;
          end else if (rsp_here) begin
            device_sent <= 1'b0;
          end
          if (rsp_here && s_wrsp_opcode == IOCB_RSP_RETRY) begin
            retried <= 1'b1;
          end else if (s_wregrant_valid && s_wregrant_index == INDEX) begin
            retried <= 1'b0;
          end
          if (data_sent && m_wb_index == INDEX && m_wb_atomic != 0) begin
            atomic_sent <= 1'b1;
          end else if (s_atomic_done_valid && s_atomic_done_ready && s_atomic_done_index == INDEX) begin
            atomic_sent <= 1'b0;
          end
          if (wt_alloc_valid && wt_alloc_index == INDEX) begin
            filling <= !(line_done_valid && line_done_index == INDEX);
          end else if (line_done_valid && line_done_index == INDEX) begin
            filling <= 1'b0;
          end
          holding <= grant_onehot[tracker] || (holding && !write_back_here && !release_here);
        end
      end

      // ANSWERS
      response_answers :
      assume property (@(posedge clk) !(rsp_here && !(
          (asked && !asked_data && s_wrsp_opcode == IOCB_RSP_GRANT) ||
          (asked && asked_retry && s_wrsp_opcode == IOCB_RSP_RETRY) ||
          (device_sent && s_wrsp_opcode == IOCB_RSP_COMPLETION))));
      grant_data_answers :
      assume property (@(posedge clk) !(dat_here && (!(asked && asked_data) || rsp_here)));
      credit_grant_after_retry :
      assume property (@(posedge clk) !(s_wregrant_valid && s_wregrant_index == INDEX && !retried));
      result_after_atomic :
      assume property (@(posedge clk) !(s_atomic_done_valid && s_atomic_done_index == INDEX && !atomic_sent));

      // FRONT END
      line_done_once :
      assume property (@(posedge clk) !(line_done_valid && line_done_index == INDEX &&
          !filling && !(wt_alloc_valid && wt_alloc_index == INDEX)));

      // ONE HOLDER PER LINE
      for (other = 0; other < WRITE_TRACKERS; other = other + 1) begin : g_other
        if (other != tracker) begin : g_pair
          grant_free_line :
          assume property (@(posedge clk) !(grant_onehot[tracker] &&
              (holding_flat[other] || grant_onehot[other]) &&
              wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] ==
              wt_line_flat[other*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]));
        end
      end
    end
  endgenerate

  alloc_free_head :
  assume property (@(posedge clk)
      !(wt_alloc_valid && !(wt_free_valid && wt_alloc_index == wt_free_index)));
  no_device_atomic :
  assume property (@(posedge clk)
      !(wt_alloc_valid && iocb_is_atomic(wt_alloc_opcode) && wt_alloc_rtype == IOCB_RTYPE_DEVICE));

endmodule

// HOME SIDE OF THE READ TRACKER PROOF
// The ordering table allocates the head of the free list. The reorder unit
// releases a tracker only while its line is ready, and once per allocation,
// because it learns of each line once from rt_alloc and releases it after the
// line's last beat. The write tracker sends an atomic's ATOMIC message once
// per allocation, and not in the cycle of the read allocation or the next,
// because it leaves from the write-back path several registers after
// wt_alloc. The home answers each read lane request and each ATOMIC message
// once (H2), with READ_DATA or ATOMIC_RESULT for a read or an atomic,
// COMPLETION for CLEAN and INVALIDATE, and RETRY only for a request sent with
// allow_retry high, and sends a credit grant only to a retried request. A
// second read-lane credit in hand implies a first, which is still there in
// the next cycle.
module iocb_read_home_env #(
    parameter READ_TRACKERS = 4
) (
    clk,
    rst_n,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_opcode,
    rt_ready,
    rt_release_valid,
    rt_release_index,
    atomic_sent_valid,
    atomic_sent_index,
    m_rreq_valid,
    m_rreq_ready,
    m_rreq_spare,
    m_rreq_opcode,
    m_rreq_index,
    m_rreq_allow_retry,
    s_rrsp_valid,
    s_rrsp_opcode,
    s_rrsp_index,
    s_rregrant_valid,
    s_rregrant_index,
    s_rdat_valid,
    s_rdat_index
);

  `include "iocb_defs.vh"

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [READ_TRACKERS-1:0] rt_ready;
  input wire rt_release_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  input wire atomic_sent_valid;
  input wire [RT_INDEX_WIDTH-1:0] atomic_sent_index;
  input wire m_rreq_valid;
  input wire m_rreq_ready;
  input wire m_rreq_spare;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rreq_opcode;
  input wire [RT_INDEX_WIDTH-1:0] m_rreq_index;
  input wire m_rreq_allow_retry;
  input wire s_rrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_rrsp_opcode;
  input wire [RT_INDEX_WIDTH-1:0] s_rrsp_index;
  input wire s_rregrant_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rregrant_index;
  input wire s_rdat_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rdat_index;

  wire request_sent;

  assign request_sent = m_rreq_valid & m_rreq_ready;

  // READ LANE CREDITS
  reg spare_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      spare_prev <= 1'b0;
    end else begin
      spare_prev <= m_rreq_spare;
    end
  end

  read_spare_credit :
  assume property (@(posedge clk) !(m_rreq_spare && !m_rreq_ready));
  read_spare_kept :
  assume property (@(posedge clk) !(spare_prev && !m_rreq_ready));

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      reg asked;  // request or ATOMIC at the home, not yet answered
      reg asked_data;  // answered on the data channel
      reg asked_retry;
      reg retried;  // RETRY taken, credit grant not yet sent
      reg atomic_owed;  // atomic allocated, ATOMIC message not yet sent
      reg atomic_new;  // atomic allocated in the previous cycle
      reg released;  // released since its allocation
      wire alloc_here;
      wire request_here;
      wire atomic_here;
      wire rsp_here;
      wire dat_here;
      wire regrant_here;
      wire release_here;

      assign alloc_here = rt_alloc_valid && rt_alloc_index == INDEX;
      assign request_here = request_sent && m_rreq_index == INDEX;
      assign atomic_here = atomic_sent_valid && atomic_sent_index == INDEX;
      assign rsp_here = s_rrsp_valid && s_rrsp_index == INDEX;
      assign dat_here = s_rdat_valid && s_rdat_index == INDEX;
      assign regrant_here = s_rregrant_valid && s_rregrant_index == INDEX;
      assign release_here = rt_release_valid && rt_release_index == INDEX;

      always @(posedge clk) begin
        if (!rst_n) begin
          asked <= 1'b0;
          asked_data <= 1'b0;
          asked_retry <= 1'b0;
          retried <= 1'b0;
          atomic_owed <= 1'b0;
          atomic_new <= 1'b0;
          released <= 1'b0;
        end else begin
          atomic_new <= alloc_here && iocb_is_atomic(rt_alloc_opcode);
          if (request_here) begin
            asked <= 1'b1;
            asked_data <= m_rreq_opcode != IOCB_REQ_CLEAN && m_rreq_opcode != IOCB_REQ_INVALIDATE;
            asked_retry <= m_rreq_allow_retry;
          end else if (atomic_here) begin
            asked <= 1'b1;
            asked_data <= 1'b1;
            asked_retry <= 1'b0;
          end else if (rsp_here || dat_here) begin
            asked <= 1'b0;
          end
          if (rsp_here && s_rrsp_opcode == IOCB_RSP_RETRY) begin
            retried <= 1'b1;
          end else if (regrant_here) begin
            retried <= 1'b0;
          end
          if (alloc_here) begin
            atomic_owed <= iocb_is_atomic(rt_alloc_opcode);
          end else if (atomic_here) begin
            atomic_owed <= 1'b0;
          end
          released <= release_here || (released && !alloc_here);
        end
      end

      // ANSWERS
      read_response_answers :
      assume property (@(posedge clk) !(rsp_here && !(
          (asked && !asked_data && s_rrsp_opcode == IOCB_RSP_COMPLETION) ||
          (asked && asked_retry && s_rrsp_opcode == IOCB_RSP_RETRY))));
      read_data_answers :
      assume property (@(posedge clk) !(dat_here && (!(asked && asked_data) || rsp_here)));
      read_credit_grant_after_retry :
      assume property (@(posedge clk) !(regrant_here && !retried));

      // WRITE TRACKER AND REORDER UNIT
      atomic_sent_once :
      assume property (@(posedge clk) !(atomic_here && (!atomic_owed || atomic_new)));
      release_ready_once :
      assume property (@(posedge clk) !(release_here && (!rt_ready[tracker] || released)));
    end
  endgenerate

  read_alloc_free_head :
  assume property (@(posedge clk)
      !(rt_alloc_valid && !(rt_free_valid && rt_alloc_index == rt_free_index)));

endmodule
