// Snoop queue, two-stage address CAM and snoop decision.
module iocb_snoop_engine #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    s_snp_valid,
    s_snp_opcode,
    s_snp_id,
    s_snp_home,
    s_snp_line,
    wt_line_flat,
    wt_busy,
    wt_holdable,
    wt_releasable,
    wt_commit_valid,
    wt_commit_index,
    rt_line_flat,
    rt_watched,
    snp_release_valid,
    snp_release_index,
    snp_hold_valid,
    snp_hold_index,
    snp_mark,
    m_snprsp_valid,
    m_snprsp_ready,
    m_snprsp_opcode,
    m_snprsp_id,
    m_snprsp_home,
    snp_retire_valid,
    snp_retire_held
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam SLOT_INDEX_WIDTH = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1;
  localparam QUEUE_SLOTS = 1 << SLOT_INDEX_WIDTH;
  localparam QUEUE_COUNT_WIDTH = SLOT_INDEX_WIDTH + 1;
  localparam [SLOT_INDEX_WIDTH-1:0] SLOT_STEP = 1;
  localparam ENTRY_WIDTH = 2 + IOCB_SNOOP_ID_WIDTH + IOCB_HOME_WIDTH;
  localparam ENTRY_RELEASED_BIT = ENTRY_WIDTH - 1;
  localparam ENTRY_HELD_BIT = ENTRY_WIDTH - 2;

  input wire clk;
  input wire rst_n;
  input wire s_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_snp_line;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire [WRITE_TRACKERS-1:0] wt_holdable;
  input wire [WRITE_TRACKERS-1:0] wt_releasable;
  input wire wt_commit_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  input wire [READ_TRACKERS-1:0] rt_watched;
  output wire snp_release_valid;
  output wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  output wire snp_hold_valid;
  output wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  output wire [READ_TRACKERS-1:0] snp_mark;
  output wire m_snprsp_valid;
  input wire m_snprsp_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_snprsp_opcode;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_snprsp_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_snprsp_home;
  output wire snp_retire_valid;
  output wire snp_retire_held;

  // STAGE ONE COMPARE
  wire [WRITE_TRACKERS-1:0] write_match;
  wire [READ_TRACKERS-1:0] read_match;

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_write_compare
      assign write_match[tracker] = wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] == s_snp_line;
    end
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_read_compare
      assign read_match[tracker] = rt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] == s_snp_line;
    end
  endgenerate

  // STAGE ONE REGISTERS
  reg stage_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] stage_opcode_reg;
  reg [IOCB_SNOOP_ID_WIDTH-1:0] stage_id_reg;
  reg [IOCB_HOME_WIDTH-1:0] stage_home_reg;
  reg [WRITE_TRACKERS-1:0] write_hit_reg;
  reg [READ_TRACKERS-1:0] read_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= s_snp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_snp_valid) begin
      stage_opcode_reg <= s_snp_opcode;
      stage_id_reg <= s_snp_id;
      stage_home_reg <= s_snp_home;
      write_hit_reg <= write_match;
      read_hit_reg <= read_match;
    end
  end

  // STAGE TWO QUALIFY
  wire [WRITE_TRACKERS-1:0] hold_hits;
  wire [WRITE_TRACKERS-1:0] release_hits;
  wire [WT_INDEX_WIDTH-1:0] granted_index;
  wire opcode_known;
  wire decide;
  wire hold_decided;
  wire release_decided;
  wire commit_now;
  wire park;
  wire mark_enable;
  wire already_parked;

  assign hold_hits = write_hit_reg & wt_busy & wt_holdable;
  assign release_hits = write_hit_reg & wt_busy & wt_releasable;

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS),
      .INDEX_WIDTH(WT_INDEX_WIDTH)
  ) u_granted_encoder (
      .onehot(hold_hits | release_hits),
      .index(granted_index)
  );

  // An undefined opcode is answered SNOOP_INVALID and touches no tracker.
  assign opcode_known = (stage_opcode_reg == IOCB_SNP_INVALIDATE)
                      | (stage_opcode_reg == IOCB_SNP_SHARE);
  assign decide = stage_valid_reg & opcode_known;

  // DECISION
  // A write that commits in the decision cycle is answered at once and gets
  // no hold, because its write-back does not use a reserved credit.
  assign hold_decided = decide & (|hold_hits);
  assign release_decided = decide & (|release_hits);
  assign commit_now = hold_decided & wt_commit_valid & (wt_commit_index == granted_index);
  assign park = hold_decided & ~commit_now;
  assign mark_enable = decide & ((stage_opcode_reg == IOCB_SNP_INVALIDATE) | (|release_hits));

  assign snp_hold_valid = park & ~already_parked;
  assign snp_hold_index = granted_index;
  assign snp_release_valid = release_decided;
  assign snp_release_index = granted_index;
  assign snp_mark = read_hit_reg & rt_watched & {READ_TRACKERS{mark_enable}};

  // PARKED SNOOPS
  // A parked write stays holdable, so a later snoop of its line is parked on
  // it too. Only the first hold goes to the write tracker and only its answer
  // is marked held, because the write has one reserved write-back. The
  // answers of committed slots leave one per cycle, oldest parked first, so a
  // snoop waits only for snoops parked before it. commit_match is the one
  // slot answered in this cycle.
  reg [SNOOP_DEPTH-1:0] parked_valid_reg;
  reg [SNOOP_DEPTH-1:0] parked_done_reg;  // write committed, answer not yet queued
  reg [SNOOP_DEPTH-1:0] parked_extra_reg;  // parked behind an earlier snoop of the write
  reg [SNOOP_DEPTH*SNOOP_DEPTH-1:0] parked_older_reg;  // per slot, the slots parked before it
  reg [WT_INDEX_WIDTH-1:0] parked_tracker_reg[0:SNOOP_DEPTH-1];
  reg [IOCB_SNOOP_ID_WIDTH-1:0] parked_id_reg[0:SNOOP_DEPTH-1];
  reg [IOCB_HOME_WIDTH-1:0] parked_home_reg[0:SNOOP_DEPTH-1];

  wire [SNOOP_DEPTH-1:0] free_slot;
  wire free_slot_unused;  // always found, at most SNOOP_DEPTH snoops are inside
  wire [SNOOP_DEPTH-1:0] answer_request;
  reg [SNOOP_DEPTH-1:0] commit_match;
  reg [SNOOP_DEPTH-1:0] commit_seen;
  reg [SNOOP_DEPTH-1:0] waiting_on_granted;
  reg [IOCB_SNOOP_ID_WIDTH-1:0] commit_id;
  reg [IOCB_HOME_WIDTH-1:0] commit_home;
  reg commit_extra;
  integer slot;
  integer pick;
  integer fill;
  integer candidate;
  integer row;

  iocb_priority_picker #(
      .N(SNOOP_DEPTH)
  ) u_free_slot_picker (
      .request(~parked_valid_reg),
      .grant(free_slot),
      .valid(free_slot_unused)
  );

  always @* begin
    for (slot = 0; slot < SNOOP_DEPTH; slot = slot + 1) begin
      commit_seen[slot] = parked_valid_reg[slot] & ~parked_done_reg[slot] & wt_commit_valid
                        & (parked_tracker_reg[slot] == wt_commit_index);
      waiting_on_granted[slot] = parked_valid_reg[slot] & ~parked_done_reg[slot]
                               & (parked_tracker_reg[slot] == granted_index);
    end
  end

  assign already_parked = |waiting_on_granted;

  // OLDEST ANSWER FIRST
  assign answer_request = parked_done_reg | commit_seen;

  always @* begin
    for (candidate = 0; candidate < SNOOP_DEPTH; candidate = candidate + 1) begin
      commit_match[candidate] = answer_request[candidate]
          & ~|(answer_request & parked_older_reg[candidate*SNOOP_DEPTH+:SNOOP_DEPTH]);
    end
  end

  always @* begin
    commit_id = {IOCB_SNOOP_ID_WIDTH{1'b0}};
    commit_home = {IOCB_HOME_WIDTH{1'b0}};
    commit_extra = 1'b0;
    for (pick = 0; pick < SNOOP_DEPTH; pick = pick + 1) begin
      commit_id = commit_id | ({IOCB_SNOOP_ID_WIDTH{commit_match[pick]}} & parked_id_reg[pick]);
      commit_home = commit_home | ({IOCB_HOME_WIDTH{commit_match[pick]}} & parked_home_reg[pick]);
      commit_extra = commit_extra | (commit_match[pick] & parked_extra_reg[pick]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      parked_valid_reg <= {SNOOP_DEPTH{1'b0}};
      parked_done_reg  <= {SNOOP_DEPTH{1'b0}};
    end else begin
      parked_valid_reg <= (parked_valid_reg & ~commit_match) | (free_slot & {SNOOP_DEPTH{park}});
      parked_done_reg  <= (parked_done_reg | commit_seen) & ~commit_match;
    end
  end

  // A slot freed here is still valid in this cycle, so free_slot never
  // names it and the new row holds only slots that stay parked.
  always @(posedge clk) begin
    if (!rst_n) begin
      parked_older_reg <= {(SNOOP_DEPTH * SNOOP_DEPTH) {1'b0}};
    end else begin
      for (row = 0; row < SNOOP_DEPTH; row = row + 1) begin
        if (park && free_slot[row]) begin
          parked_older_reg[row*SNOOP_DEPTH+:SNOOP_DEPTH] <= parked_valid_reg & ~commit_match;
        end else begin
          parked_older_reg[row*SNOOP_DEPTH+:SNOOP_DEPTH] <=
              parked_older_reg[row*SNOOP_DEPTH+:SNOOP_DEPTH] & ~commit_match;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (fill = 0; fill < SNOOP_DEPTH; fill = fill + 1) begin
      if (park && free_slot[fill]) begin
        parked_extra_reg[fill] <= already_parked;
        parked_tracker_reg[fill] <= granted_index;
        parked_id_reg[fill] <= stage_id_reg;
        parked_home_reg[fill] <= stage_home_reg;
      end
    end
  end

  // RESPONSE QUEUE
  // Up to two answers enter per cycle. A parked snoop was decided earlier,
  // so its answer goes ahead of the one decided in the same cycle.
  reg [ENTRY_WIDTH-1:0] queue_entry_reg[0:QUEUE_SLOTS-1];
  reg [SLOT_INDEX_WIDTH-1:0] write_pointer_reg;
  reg [SLOT_INDEX_WIDTH-1:0] read_pointer_reg;
  reg [QUEUE_COUNT_WIDTH-1:0] queue_count_reg;

  wire push_commit;
  wire push_decision;
  wire pop;
  wire [SLOT_INDEX_WIDTH-1:0] decision_pointer;
  wire [ENTRY_WIDTH-1:0] commit_entry;
  wire [ENTRY_WIDTH-1:0] decision_entry;
  wire [ENTRY_WIDTH-1:0] head_entry;
  reg [QUEUE_COUNT_WIDTH-1:0] queue_count_next;

  assign push_commit = |commit_match;
  assign push_decision = stage_valid_reg & ~park;
  assign pop = m_snprsp_valid & m_snprsp_ready;
  assign decision_pointer = push_commit ? write_pointer_reg + SLOT_STEP : write_pointer_reg;
  assign commit_entry = {1'b0, ~commit_extra, commit_id, commit_home};
  assign decision_entry = {release_decided, 1'b0, stage_id_reg, stage_home_reg};

  always @* begin
    queue_count_next = queue_count_reg;
    if (push_commit) begin
      queue_count_next = queue_count_next + 1'b1;
    end
    if (push_decision) begin
      queue_count_next = queue_count_next + 1'b1;
    end
    if (pop) begin
      queue_count_next = queue_count_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {SLOT_INDEX_WIDTH{1'b0}};
      read_pointer_reg <= {SLOT_INDEX_WIDTH{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_WIDTH{1'b0}};
    end else begin
      write_pointer_reg <= push_decision ? decision_pointer + SLOT_STEP : decision_pointer;
      read_pointer_reg <= pop ? read_pointer_reg + SLOT_STEP : read_pointer_reg;
      queue_count_reg <= queue_count_next;
    end
  end

  always @(posedge clk) begin
    if (push_commit) begin
      queue_entry_reg[write_pointer_reg] <= commit_entry;
    end
    if (push_decision) begin
      queue_entry_reg[decision_pointer] <= decision_entry;
    end
  end

  // RESPONSE OUT
  assign head_entry = queue_entry_reg[read_pointer_reg];

  assign m_snprsp_valid = queue_count_reg != {QUEUE_COUNT_WIDTH{1'b0}};
  assign m_snprsp_opcode = head_entry[ENTRY_RELEASED_BIT] ? IOCB_RSP_SNOOP_RELEASED : IOCB_RSP_SNOOP_INVALID;
  assign m_snprsp_id = head_entry[IOCB_HOME_WIDTH+:IOCB_SNOOP_ID_WIDTH];
  assign m_snprsp_home = head_entry[IOCB_HOME_WIDTH-1:0];
  assign snp_retire_valid = pop;
  assign snp_retire_held = head_entry[ENTRY_HELD_BIT];

endmodule
