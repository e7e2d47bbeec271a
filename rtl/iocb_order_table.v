// Ordering table: allocation CAM, stream lists and commit eligibility.
module iocb_order_table #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_wline_valid,
    s_wline_ready,
    s_wline_id,
    s_wline_tag,
    s_wline_relaxed,
    s_wline_ido,
    s_wline_poison,
    s_wline_nosnoop,
    s_wline_opcode,
    s_wline_rtype,
    s_wline_line,
    s_wline_stamp,
    s_wline_bidx,
    s_wline_rbidx,
    s_wline_hold,
    s_wline_index,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_relaxed,
    s_rline_ido,
    s_rline_nosnoop,
    s_rline_opcode,
    s_rline_rtype,
    s_rline_line,
    s_rline_mask,
    s_rline_stamp,
    s_read_frontier,
    s_rline_rbidx,
    s_rline_hold,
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
    bar_alloc_valid,
    bar_alloc_bidx,
    bar_bdone_valid,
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
    rt_alloc_rbidx,
    rt_alloc_wt_index,
    wt_line_flat,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    wt_barrier_blocked,
    wt_may_request,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    rt_may_issue,
    rt_may_issue_stored,
    rt_order_point,
    wt_id_flat,
    wt_tag_flat,
    rt_id_flat,
    rt_tag_flat,
    wt_alloc_id,
    wt_alloc_tag,
    rt_alloc_id,
    rt_alloc_tag
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);

  input wire clk;
  input wire rst_n;
  input wire s_wline_valid;
  output wire s_wline_ready;
  input wire [ID_WIDTH-1:0] s_wline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input wire s_wline_relaxed;
  input wire s_wline_ido;
  input wire s_wline_poison;
  input wire s_wline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_wline_line;
  input wire [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input wire [B_INDEX_WIDTH-1:0] s_wline_bidx;
  input wire [R_INDEX_WIDTH-1:0] s_wline_rbidx;  // atomics only
  input wire s_wline_hold;  // an atomic may not be taken
  output wire [WT_INDEX_WIDTH-1:0] s_wline_index;
  input wire s_rline_valid;
  output wire s_rline_ready;
  input wire [ID_WIDTH-1:0] s_rline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input wire s_rline_relaxed;
  input wire s_rline_ido;
  input wire s_rline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input wire [IOCB_LINE_BYTES-1:0] s_rline_mask;
  input wire [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input wire [IOCB_STAMP_WIDTH-1:0] s_read_frontier;  // no read still to come is older
  input wire [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  input wire s_rline_hold;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  output wire wt_alloc_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  output wire wt_alloc_nosnoop;
  output wire wt_alloc_poison;
  output wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  output wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  output wire bar_alloc_valid;
  output wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  input wire bar_bdone_valid;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  output wire rt_alloc_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  output wire rt_alloc_nosnoop;
  output wire rt_alloc_relaxed;
  output wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  output wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  output wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  output wire [WRITE_TRACKERS-1:0] wt_may_request;
  output wire [WRITE_TRACKERS-1:0] wt_may_commit;
  output wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  output wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  output wire [READ_TRACKERS-1:0] rt_may_issue;
  output wire [READ_TRACKERS-1:0] rt_may_issue_stored;
  output wire [READ_TRACKERS-1:0] rt_order_point;
  output wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  output wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  output wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  output wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;
  output wire [ID_WIDTH-1:0] wt_alloc_id;
  output wire [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  output wire [ID_WIDTH-1:0] rt_alloc_id;
  output wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;

  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;
  localparam LIST_LINE = 2;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;
  localparam LIST_STAMP_WIDTH = LISTS * IOCB_STAMP_WIDTH;
  localparam BARRIER_COUNT_WIDTH = $clog2(IOCB_BARRIERS + 1);
  localparam [BARRIER_COUNT_WIDTH-1:0] BARRIERS_FULL = IOCB_BARRIERS[BARRIER_COUNT_WIDTH-1:0];

  function automatic stamp_older;
    input [IOCB_STAMP_WIDTH-1:0] first;
    input [IOCB_STAMP_WIDTH-1:0] second;
    reg [IOCB_STAMP_WIDTH-1:0] distance;
    begin
      distance = second - first;
      stamp_older = (distance != {IOCB_STAMP_WIDTH{1'b0}}) && !distance[IOCB_STAMP_WIDTH-1];
    end
  endfunction

  function automatic [WRITE_TRACKERS-1:0] write_decode;
    input [WT_INDEX_WIDTH-1:0] index;
    begin
      write_decode = {{(WRITE_TRACKERS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  function automatic [READ_TRACKERS-1:0] read_decode;
    input [RT_INDEX_WIDTH-1:0] index;
    begin
      read_decode = {{(READ_TRACKERS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // RETIRE REGISTER
  // A retire is unlinked in the next cycle, which keeps the write tracker's
  // commit choice out of the unlink. The entries forward the pending unlink
  // to their outputs, so eligibility still shows it one cycle after the
  // retire.
  reg unlink_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] unlink_index_reg;
  reg [WRITE_TRACKERS-1:0] unlink_onehot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unlink_valid_reg  <= 1'b0;
      unlink_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      unlink_valid_reg  <= wt_retire_valid;
      unlink_onehot_reg <= write_decode(wt_retire_index) & {WRITE_TRACKERS{wt_retire_valid}};
    end
  end

  always @(posedge clk) begin
    unlink_index_reg <= wt_retire_index;
  end

  // WRITE LINK STAGE
  reg link_write_valid_reg;
  reg link_write_barrier_reg;
  reg [WT_INDEX_WIDTH-1:0] link_write_index_reg;
  reg [ID_WIDTH-1:0] link_write_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] link_write_tag_reg;
  reg link_write_ido_reg;
  reg link_write_relaxed_reg;
  reg [LINE_ADDR_WIDTH-1:0] link_write_line_reg;
  reg [IOCB_STAMP_WIDTH-1:0] link_write_stamp_reg;
  reg [B_INDEX_WIDTH-1:0] link_write_bidx_reg;
  reg write_pending_reg;  // last allocation not yet on wt_busy
  reg [WT_INDEX_WIDTH-1:0] write_last_index_reg;
  reg [BARRIER_COUNT_WIDTH-1:0] barrier_count_reg;  // allocated, no bdone yet

  // READ LINK STAGE
  reg read_link_valid_reg;
  reg read_link_first_reg;  // compare results still to be collected
  reg [ID_WIDTH-1:0] read_link_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] read_link_tag_reg;
  reg read_link_relaxed_reg;
  reg read_link_ido_reg;
  reg read_link_nosnoop_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] read_link_opcode_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] read_link_rtype_reg;
  reg [LINE_ADDR_WIDTH-1:0] read_link_line_reg;
  reg [IOCB_LINE_BYTES-1:0] read_link_mask_reg;
  reg [R_INDEX_WIDTH-1:0] read_link_rbidx_reg;
  reg read_link_new_wait_reg;  // behind the write accepted with it
  reg read_link_new_line_reg;
  reg [WT_INDEX_WIDTH-1:0] read_link_new_index_reg;
  reg held_wait_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] held_wait_index_reg;
  reg held_line_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] held_line_index_reg;

  // TRANSFER
  wire write_is_barrier;
  wire write_is_device;
  wire write_is_atomic;
  wire atomic_ready;
  wire atomic_alloc;
  wire read_is_device;
  wire read_take;
  wire write_take;
  wire write_alloc;
  wire barrier_in_link;
  wire barrier_waiting;
  wire read_before_write;
  wire device_hold;

  assign write_is_barrier = s_wline_opcode == IOCB_AXOP_BARRIER;
  assign write_is_device = s_wline_rtype == IOCB_RTYPE_DEVICE;
  assign write_is_atomic = iocb_is_atomic(s_wline_opcode);
  assign read_is_device = s_rline_rtype == IOCB_RTYPE_DEVICE;
  assign read_take = s_rline_valid && s_rline_ready;
  assign barrier_in_link = link_write_valid_reg && link_write_barrier_reg;
  assign barrier_waiting = barrier_in_link &&
      (write_pending_reg || barrier_count_reg == BARRIERS_FULL);

  // A write shares its stamp with the last read accepted before it.
  assign read_before_write = !stamp_older(s_wline_stamp, s_rline_stamp);

  // A device write is held while an older device read has not had its
  // rt_alloc, because the maintenance unit orders device accesses by their
  // allocation pulses and a write pulses one cycle earlier than a read.
  assign device_hold = write_is_device && !write_is_barrier &&
      ((read_link_valid_reg && read_link_rtype_reg == IOCB_RTYPE_DEVICE) ||
       (read_take && read_is_device && read_before_write));

  // A write is also held in the cycle its barrier leaves, because the
  // maintenance unit does not block a write allocated with the barrier.
  // An atomic takes its read tracker in the transfer cycle, so it waits while
  // a read in the link stage holds the read free list. The front end keeps it
  // away from the middle of a read burst.
  // The front end refuses atomics in device regions, so the device hold is
  // left out of an atomic's ready. This keeps the read line's stamp compare
  // off the read allocation.
  assign atomic_ready = wt_free_valid && !barrier_in_link && rt_free_valid &&
      !read_link_valid_reg && !s_wline_hold;
  assign s_wline_ready = write_is_barrier ? !barrier_waiting :
      write_is_atomic ? atomic_ready : (wt_free_valid && !barrier_in_link && !device_hold);
  assign s_rline_ready = rt_free_valid && !s_rline_hold;
  assign write_take = s_wline_valid && s_wline_ready;
  assign write_alloc = write_take && !write_is_barrier;
  assign atomic_alloc = s_wline_valid && write_is_atomic && atomic_ready;
  assign s_wline_index = wt_free_index;

  // WRITE ALLOCATION
  assign wt_alloc_valid = write_alloc;
  assign wt_alloc_index = wt_free_index;
  assign wt_alloc_line = s_wline_line;
  assign wt_alloc_opcode = s_wline_opcode;
  assign wt_alloc_rtype = s_wline_rtype;
  assign wt_alloc_nosnoop = s_wline_nosnoop;
  assign wt_alloc_poison = s_wline_poison;
  assign wt_alloc_bidx = s_wline_bidx;
  assign wt_alloc_rt_index = rt_free_index;

  // COMPARE BYPASSES
  // The write in the link stage is not in the table yet, so the new line is
  // compared with it directly. A read also sees the write accepted with it.
  wire link_write_live;
  wire [LISTS-1:0] write_bypass;
  wire new_same_wait;
  wire new_same_line;
  wire new_older;
  wire link_same_wait;
  wire link_same_line;
  wire link_older;
  wire read_new_wait;
  wire read_new_line;
  wire read_bypass_wait;
  wire read_bypass_line;
  wire read_table_wait;
  wire read_table_line;

  assign link_write_live = link_write_valid_reg && !link_write_barrier_reg;
  assign write_bypass[LIST_ID] = write_alloc && link_write_live && s_wline_id == link_write_id_reg;
  assign write_bypass[LIST_TAG] = write_bypass[LIST_ID] && s_wline_tag == link_write_tag_reg;
  assign write_bypass[LIST_LINE] = write_alloc && link_write_live &&
      s_wline_line == link_write_line_reg;

  assign new_same_wait = s_wline_id == s_rline_id && (!s_rline_ido || s_wline_tag == s_rline_tag);
  assign new_same_line = s_wline_line == s_rline_line;
  assign new_older = stamp_older(s_wline_stamp, s_rline_stamp);
  assign link_same_wait = link_write_id_reg == s_rline_id &&
      (!s_rline_ido || link_write_tag_reg == s_rline_tag);
  assign link_same_line = link_write_line_reg == s_rline_line;
  assign link_older = stamp_older(link_write_stamp_reg, s_rline_stamp);

  assign read_new_wait = read_take && write_alloc && new_same_wait && new_older;
  assign read_new_line = read_take && write_alloc && new_same_line && new_older;
  assign read_bypass_wait = read_take && !read_new_wait && link_write_live && link_same_wait &&
      link_older;
  assign read_bypass_line = read_take && !read_new_line && link_write_live && link_same_line &&
      link_older;
  assign read_table_wait = read_take && !read_new_wait && !read_bypass_wait;
  assign read_table_line = read_take && !read_new_line && !read_bypass_line;

  // ROW REDUCTIONS
  // entry_live is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_TRACKERS-1:0] entry_live;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_pred_index;
  wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_pred_stamp;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_aged;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_succ_index;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_chainable;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_tail;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_write_found_index;
  wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_write_found_stamp;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_aged;
  wire [WRITE_TRACKERS-1:0] entry_read_found_wait_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_wait_index;
  wire [WRITE_TRACKERS-1:0] entry_read_found_line_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_line_index;

  wire [LISTS-1:0] unlink_pred_valid;
  wire [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  wire [LIST_STAMP_WIDTH-1:0] unlink_pred_stamp;
  wire [LISTS-1:0] unlink_pred_aged;
  wire [LISTS-1:0] unlink_succ_valid;
  wire [LIST_INDEX_WIDTH-1:0] unlink_succ_index;
  wire [LISTS-1:0] unlink_succ_chainable;
  wire [LISTS-1:0] unlink_tail;
  wire [LISTS-1:0] write_found_valid;
  wire [LIST_INDEX_WIDTH-1:0] write_found_index;
  wire [LIST_STAMP_WIDTH-1:0] write_found_stamp;
  wire [LISTS-1:0] write_found_aged;
  wire any_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] any_wait_index;
  wire any_line_valid;
  wire [WT_INDEX_WIDTH-1:0] any_line_index;

  iocb_order_table_rows #(
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_rows (
      .unlink_onehot(unlink_onehot_reg),
      .entry_pred_valid(entry_pred_valid),
      .entry_pred_index(entry_pred_index),
      .entry_pred_stamp(entry_pred_stamp),
      .entry_pred_aged(entry_pred_aged),
      .entry_succ_valid(entry_succ_valid),
      .entry_succ_index(entry_succ_index),
      .entry_succ_chainable(entry_succ_chainable),
      .entry_tail(entry_tail),
      .entry_write_found_valid(entry_write_found_valid),
      .entry_write_found_index(entry_write_found_index),
      .entry_write_found_stamp(entry_write_found_stamp),
      .entry_write_found_aged(entry_write_found_aged),
      .entry_read_found_wait_valid(entry_read_found_wait_valid),
      .entry_read_found_wait_index(entry_read_found_wait_index),
      .entry_read_found_line_valid(entry_read_found_line_valid),
      .entry_read_found_line_index(entry_read_found_line_index),
      .unlink_pred_valid(unlink_pred_valid),
      .unlink_pred_index(unlink_pred_index),
      .unlink_pred_stamp(unlink_pred_stamp),
      .unlink_pred_aged(unlink_pred_aged),
      .unlink_succ_valid(unlink_succ_valid),
      .unlink_succ_index(unlink_succ_index),
      .unlink_succ_chainable(unlink_succ_chainable),
      .unlink_tail(unlink_tail),
      .write_found_valid(write_found_valid),
      .write_found_index(write_found_index),
      .write_found_stamp(write_found_stamp),
      .write_found_aged(write_found_aged),
      .read_found_wait_valid(any_wait_valid),
      .read_found_wait_index(any_wait_index),
      .read_found_line_valid(any_line_valid),
      .read_found_line_index(any_line_index)
  );

  // WRITE LINK
  // The predecessor found may be the write unlinked in this cycle, in which
  // case the new write goes behind that write's own predecessor.
  reg [LISTS-1:0] link_pred_valid;
  reg [LIST_INDEX_WIDTH-1:0] link_pred_index;
  reg [LIST_STAMP_WIDTH-1:0] link_pred_stamp;
  reg [LISTS-1:0] link_pred_aged;
  reg [LISTS-1:0] link_chainable;
  integer link_list;

  always @* begin
    link_pred_valid = write_found_valid;
    link_pred_index = write_found_index;
    link_pred_stamp = write_found_stamp;
    link_pred_aged  = write_found_aged;

    for (link_list = 0; link_list < LISTS; link_list = link_list + 1) begin
      if (write_found_valid[link_list] && unlink_valid_reg &&
          write_found_index[link_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == unlink_index_reg) begin
        link_pred_valid[link_list] = unlink_pred_valid[link_list];
        link_pred_index[link_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
            unlink_pred_index[link_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        link_pred_stamp[link_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
            unlink_pred_stamp[link_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
        link_pred_aged[link_list] = unlink_pred_aged[link_list];
      end
    end

    link_chainable[LIST_ID]   = !link_write_ido_reg && !link_write_relaxed_reg;
    link_chainable[LIST_TAG]  = link_write_ido_reg && !link_write_relaxed_reg;
    link_chainable[LIST_LINE] = 1'b0;
  end

  // READ LINK
  wire found_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] found_wait_index;
  wire found_line_valid;
  wire [WT_INDEX_WIDTH-1:0] found_line_index;

  assign found_wait_valid = read_link_first_reg ? read_link_new_wait_reg || any_wait_valid :
      held_wait_valid_reg;
  assign found_wait_index = read_link_first_reg ?
      ({WT_INDEX_WIDTH{read_link_new_wait_reg}} & read_link_new_index_reg) | any_wait_index :
      held_wait_index_reg;
  assign found_line_valid = read_link_first_reg ? read_link_new_line_reg || any_line_valid :
      held_line_valid_reg;
  assign found_line_index = read_link_first_reg ?
      ({WT_INDEX_WIDTH{read_link_new_line_reg}} & read_link_new_index_reg) | any_line_index :
      held_line_index_reg;

  wire wait_step;
  wire line_step;
  wire stepped_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] stepped_wait_index;
  wire stepped_line_valid;
  wire [WT_INDEX_WIDTH-1:0] stepped_line_index;
  wire read_link_leave;

  assign wait_step = found_wait_valid && unlink_valid_reg && found_wait_index == unlink_index_reg;
  assign line_step = found_line_valid && unlink_valid_reg && found_line_index == unlink_index_reg;
  assign stepped_wait_valid = wait_step ?
      (read_link_ido_reg ? unlink_pred_valid[LIST_TAG] : unlink_pred_valid[LIST_ID]) :
      found_wait_valid;
  assign stepped_wait_index = wait_step ?
      (read_link_ido_reg ?
          unlink_pred_index[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          unlink_pred_index[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) :
      found_wait_index;
  assign stepped_line_valid = line_step ? unlink_pred_valid[LIST_LINE] : found_line_valid;
  assign stepped_line_index = line_step ?
      unlink_pred_index[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] : found_line_index;
  assign read_link_leave = read_link_valid_reg && rt_free_valid;

  // READ ALLOCATION
  // An atomic and a read never allocate in one cycle.
  assign rt_alloc_valid = read_link_leave || atomic_alloc;
  assign rt_alloc_index = rt_free_index;
  assign rt_alloc_line = atomic_alloc ? s_wline_line : read_link_line_reg;
  assign rt_alloc_opcode = atomic_alloc ? s_wline_opcode : read_link_opcode_reg;
  assign rt_alloc_rtype = atomic_alloc ? s_wline_rtype : read_link_rtype_reg;
  assign rt_alloc_nosnoop = atomic_alloc ? s_wline_nosnoop : read_link_nosnoop_reg;
  assign rt_alloc_relaxed = atomic_alloc || read_link_relaxed_reg;
  assign rt_alloc_mask = atomic_alloc ? {IOCB_LINE_BYTES{1'b0}} : read_link_mask_reg;
  assign rt_alloc_rbidx = atomic_alloc ? s_wline_rbidx : read_link_rbidx_reg;
  assign rt_alloc_wt_index = wt_free_index;

  // ALLOCATION ID AND TAG
  assign wt_alloc_id = s_wline_id;
  assign wt_alloc_tag = s_wline_tag;
  assign rt_alloc_id = atomic_alloc ? s_wline_id : read_link_id_reg;
  assign rt_alloc_tag = atomic_alloc ? s_wline_tag : read_link_tag_reg;

  // BARRIER
  assign bar_alloc_valid = barrier_in_link && !barrier_waiting;
  assign bar_alloc_bidx = link_write_bidx_reg;

  // STAGE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      link_write_valid_reg <= 1'b0;
      link_write_barrier_reg <= 1'b0;
      write_pending_reg <= 1'b0;
      write_last_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      barrier_count_reg <= {BARRIER_COUNT_WIDTH{1'b0}};
    end else begin
      if (!barrier_waiting) begin
        link_write_valid_reg   <= write_take;
        link_write_barrier_reg <= write_is_barrier;
      end
      if (write_alloc) begin
        write_pending_reg <= 1'b1;
        write_last_index_reg <= wt_free_index;
      end else if (wt_busy[write_last_index_reg]) begin
        write_pending_reg <= 1'b0;
      end
      if (bar_alloc_valid && !bar_bdone_valid) begin
        barrier_count_reg <= barrier_count_reg + 1'b1;
      end else if (!bar_alloc_valid && bar_bdone_valid) begin
        barrier_count_reg <= barrier_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!barrier_waiting) begin
      link_write_index_reg <= wt_free_index;
      link_write_id_reg <= s_wline_id;
      link_write_tag_reg <= s_wline_tag;
      link_write_ido_reg <= s_wline_ido;
      link_write_relaxed_reg <= s_wline_relaxed;
      link_write_line_reg <= s_wline_line;
      link_write_stamp_reg <= s_wline_stamp;
      link_write_bidx_reg <= s_wline_bidx;
    end
  end

  // A read that finds no free tracker stays in the link stage and keeps
  // stepping its pointers past every write unlinked meanwhile.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_link_valid_reg <= 1'b0;
      read_link_first_reg <= 1'b0;
      read_link_new_wait_reg <= 1'b0;
      read_link_new_line_reg <= 1'b0;
      held_wait_valid_reg <= 1'b0;
      held_line_valid_reg <= 1'b0;
    end else if (read_link_valid_reg && !rt_free_valid) begin
      read_link_first_reg <= 1'b0;
      held_wait_valid_reg <= stepped_wait_valid;
      held_line_valid_reg <= stepped_line_valid;
    end else begin
      read_link_valid_reg <= read_take;
      read_link_first_reg <= read_take;
      read_link_new_wait_reg <= read_new_wait;
      read_link_new_line_reg <= read_new_line;
    end
  end

  always @(posedge clk) begin
    if (read_link_valid_reg && !rt_free_valid) begin
      held_wait_index_reg <= stepped_wait_index;
      held_line_index_reg <= stepped_line_index;
    end else begin
      read_link_id_reg <= s_rline_id;
      read_link_tag_reg <= s_rline_tag;
      read_link_relaxed_reg <= s_rline_relaxed;
      read_link_ido_reg <= s_rline_ido;
      read_link_nosnoop_reg <= s_rline_nosnoop;
      read_link_opcode_reg <= s_rline_opcode;
      read_link_rtype_reg <= s_rline_rtype;
      read_link_line_reg <= s_rline_line;
      read_link_mask_reg <= s_rline_mask;
      read_link_rbidx_reg <= s_rline_rbidx;
      read_link_new_index_reg <= wt_free_index;
    end
  end

  // ROW SELECTS
  wire [WRITE_TRACKERS-1:0] link_select;
  wire [READ_TRACKERS-1:0] free_select;
  reg [WRITE_TRACKERS*LISTS-1:0] link_behind;
  reg [WRITE_TRACKERS-1:0] behind_onehot;
  integer behind_list;
  integer behind_row;

  assign link_select = write_decode(link_write_index_reg);
  assign free_select = read_decode(rt_free_index);

  always @* begin
    for (behind_list = 0; behind_list < LISTS; behind_list = behind_list + 1) begin
      behind_onehot = write_decode(link_pred_index[behind_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]);
      for (behind_row = 0; behind_row < WRITE_TRACKERS; behind_row = behind_row + 1) begin
        link_behind[behind_row*LISTS+behind_list] = link_write_live &&
            link_pred_valid[behind_list] && behind_onehot[behind_row];
      end
    end
  end

  // WRITE ENTRIES
  genvar entry;

  generate
    for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin : g_write_entry
      localparam [WT_INDEX_WIDTH-1:0] ROW_INDEX = entry;

      iocb_order_table_write_entry #(
          .ADDR_WIDTH(ADDR_WIDTH),
          .ID_WIDTH(ID_WIDTH),
          .WRITE_TRACKERS(WRITE_TRACKERS)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .own_index(ROW_INDEX),
          .entry_line(wt_line_flat[entry*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .barrier_blocked(wt_barrier_blocked[entry]),
          .write_key_valid(write_alloc),
          .write_key_id(s_wline_id),
          .write_key_tag(s_wline_tag),
          .write_key_line(s_wline_line),
          .write_bypass(write_bypass),
          .read_key_valid(read_take),
          .read_key_id(s_rline_id),
          .read_key_tag(s_rline_tag),
          .read_key_ido(s_rline_ido),
          .read_key_line(s_rline_line),
          .read_key_stamp(s_rline_stamp),
          .read_table_wait(read_table_wait),
          .read_table_line(read_table_line),
          .read_bypass_wait(read_bypass_wait),
          .read_bypass_line(read_bypass_line),
          .read_found_ido(read_link_ido_reg),
          .read_frontier(s_read_frontier),
          .link_valid(link_write_live),
          .link_select(link_select[entry]),
          .link_index(link_write_index_reg),
          .link_id(link_write_id_reg),
          .link_tag(link_write_tag_reg),
          .link_ido(link_write_ido_reg),
          .link_relaxed(link_write_relaxed_reg),
          .link_stamp(link_write_stamp_reg),
          .link_pred_valid(link_pred_valid),
          .link_pred_index(link_pred_index),
          .link_pred_stamp(link_pred_stamp),
          .link_pred_aged(link_pred_aged),
          .link_chainable(link_chainable),
          .link_behind(link_behind[entry*LISTS+:LISTS]),
          .unlink_valid(unlink_valid_reg),
          .unlink_self(unlink_onehot_reg[entry]),
          .unlink_index(unlink_index_reg),
          .unlink_pred_valid(unlink_pred_valid),
          .unlink_pred_index(unlink_pred_index),
          .unlink_pred_stamp(unlink_pred_stamp),
          .unlink_pred_aged(unlink_pred_aged),
          .unlink_succ_valid(unlink_succ_valid),
          .unlink_succ_index(unlink_succ_index),
          .unlink_succ_chainable(unlink_succ_chainable),
          .unlink_tail(unlink_tail),
          .live(entry_live[entry]),
          .id(wt_id_flat[entry*ID_WIDTH+:ID_WIDTH]),
          .tag(wt_tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .pred_valid(entry_pred_valid[entry*LISTS+:LISTS]),
          .pred_index(entry_pred_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .pred_stamp(entry_pred_stamp[entry*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .pred_aged(entry_pred_aged[entry*LISTS+:LISTS]),
          .succ_valid(entry_succ_valid[entry*LISTS+:LISTS]),
          .succ_index(entry_succ_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .succ_chainable(entry_succ_chainable[entry*LISTS+:LISTS]),
          .tail(entry_tail[entry*LISTS+:LISTS]),
          .write_found_valid(entry_write_found_valid[entry*LISTS+:LISTS]),
          .write_found_index(entry_write_found_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .write_found_stamp(entry_write_found_stamp[entry*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .write_found_aged(entry_write_found_aged[entry*LISTS+:LISTS]),
          .read_found_wait_valid(entry_read_found_wait_valid[entry]),
          .read_found_wait_index(entry_read_found_wait_index[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .read_found_line_valid(entry_read_found_line_valid[entry]),
          .read_found_line_index(entry_read_found_line_index[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .may_request(wt_may_request[entry]),
          .may_commit(wt_may_commit[entry]),
          .chain_valid(wt_chain_valid[entry]),
          .chain_index(wt_chain_index_flat[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH])
      );
    end
  endgenerate

  // READ ENTRIES
  wire alloc_may_issue;
  wire alloc_order_point;

  // After the step past the pending unlink, because that write retired in
  // the cycle before the allocation.
  assign alloc_may_issue   = !stepped_line_valid;
  assign alloc_order_point = read_link_relaxed_reg || !stepped_wait_valid;

  generate
    for (entry = 0; entry < READ_TRACKERS; entry = entry + 1) begin : g_read_entry
      iocb_order_table_read_entry #(
          .ID_WIDTH(ID_WIDTH),
          .WRITE_TRACKERS(WRITE_TRACKERS)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .free_valid(rt_free_valid),
          .free_select(free_select[entry]),
          .alloc_valid(rt_alloc_valid),
          .alloc_id(atomic_alloc ? s_wline_id : read_link_id_reg),
          .alloc_tag(atomic_alloc ? s_wline_tag : read_link_tag_reg),
          .alloc_relaxed(rt_alloc_relaxed),
          .alloc_ido(!atomic_alloc && read_link_ido_reg),
          .alloc_wait_valid(!atomic_alloc && stepped_wait_valid),
          .alloc_wait_index(stepped_wait_index),
          .alloc_line_valid(!atomic_alloc && stepped_line_valid),
          .alloc_line_index(stepped_line_index),
          .alloc_may_issue(atomic_alloc || alloc_may_issue),
          .alloc_order_point(atomic_alloc || alloc_order_point),
          .unlink_valid(unlink_valid_reg),
          .unlink_index(unlink_index_reg),
          .unlink_pred_valid(unlink_pred_valid),
          .unlink_pred_index(unlink_pred_index),
          .id(rt_id_flat[entry*ID_WIDTH+:ID_WIDTH]),
          .tag(rt_tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .may_issue(rt_may_issue[entry]),
          .may_issue_stored(rt_may_issue_stored[entry]),
          .order_point(rt_order_point[entry])
      );
    end
  endgenerate

endmodule
